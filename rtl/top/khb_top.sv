module khb_top
  import khb_pkg::*;
#(
    parameter bit TRIPLICATE = 1'b1,
    parameter bit SCRUBBER   = 1'b1
) (
    input logic clk,
    input logic rst_n,
    output logic ready,
    output logic [CROSSING_W-1:0] crossing,

    // column ports
    input logic [NUM_COLUMNS-1:0] column_valid,
    input logic [NUM_COLUMNS-1:0][RECORD_W-1:0] column_record,
    output logic [NUM_COLUMNS-1:0] column_credit,

    // trigger
    input logic trigger_valid,
    input logic [TAG_W-1:0] trigger_tag,

    // output link
    output logic out_valid,
    output logic out_channel,
    output logic [WORD_W-1:0] out_data,
    input logic out_credit_event,
    input logic out_credit_service,

    // apb
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr
);

  khb_timebase_if time_bus ();
  khb_stream_if #(.WIDTH($bits(column_record_t))) record_bus ();
  khb_index_if admission_index ();
  khb_index_if release_index ();
  khb_index_if reader_index ();
  khb_index_if scrub_index ();
  khb_bank_if bank_bus[NUM_BANKS] ();
  khb_usage_if usage_bus ();
  khb_audit_if audit_bus ();
  khb_gate_if gate_bus ();
  khb_stream_if #(.WIDTH(WORD_W)) event_bus ();
  khb_stream_if #(.WIDTH(WORD_W)) service_bus ();
  khb_stream_if #(.WIDTH(APB_ADDR_W + APB_DATA_W)) reply_bus ();

  config_t active_config;
  config_t next_config;
  counter_pulses_t pulses;
  logic index_clearing;
  logic [NUM_BANKS-1:0] bank_sweeping;
  logic [NUM_BANKS-1:0] bank_quarantined;
  logic [NUM_BANKS-1:0][BANK_STATE_COUNT_W-1:0] state_corrected;
  logic [NUM_BANKS-1:0][BANK_STATE_COUNT_W-1:0] state_uncorrectable;
  logic [ADMISSION_STATE_COUNT_W-1:0] admission_state_corrected;
  logic [ADMISSION_STATE_COUNT_W-1:0] admission_state_uncorrectable;
  logic [STATE_COUNT_W-1:0] state_corrected_sum;
  logic [STATE_COUNT_W-1:0] state_uncorrectable_sum;
  logic report_request;
  logic [APB_ADDR_W-1:0] report_address;
  logic [APB_DATA_W-1:0] report_data;

  // ready after the relink sweep and the index clear
  // Ready stays high once it has risen, because a rebuilt bank runs the relink sweep again while
  // the rest of the block keeps working.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready <= 1'b0;
    end else if (!index_clearing && !(|bank_sweeping)) begin
      ready <= 1'b1;
    end
  end

  assign crossing = time_bus.write_ptr;

  khb_timebase #(
      .TRIPLICATE(TRIPLICATE)
  ) u_timebase (
      .clk(clk),
      .rst_n(rst_n),
      .latency_next(next_config.latency),
      .time_bus(time_bus),
      .pointer_disagree(pulses.pointer_disagree)
  );

  khb_ingress u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .column_valid(column_valid),
      .column_record(column_record),
      .column_credit(column_credit),
      .record_bus(record_bus),
      .protocol_errors(pulses.protocol_errors)
  );

  khb_admission u_admission (
      .clk(clk),
      .rst_n(rst_n),
      .time_bus(time_bus),
      .active_config(active_config),
      .record_bus(record_bus),
      .index_bus(admission_index),
      .bank_bus(bank_bus),
      .usage_bus(usage_bus),
      .audit_bus(audit_bus),
      .refused(pulses.refused),
      .late(pulses.late),
      .state_corrected(admission_state_corrected),
      .state_uncorrectable(admission_state_uncorrectable)
  );

  khb_crossing_index u_index (
      .clk(clk),
      .rst_n(rst_n),
      .time_bus(time_bus),
      .admission_bus(admission_index),
      .release_bus(release_index),
      .reader_bus(reader_index),
      .scrub_bus(scrub_index),
      .clearing(index_clearing),
      .corrected(pulses.corrected[UPSET_INDEX]),
      .uncorrectable(pulses.uncorrectable[UPSET_INDEX])
  );

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    khb_bank u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .bank_bus(bank_bus[bank]),
        .data_corrected(pulses.corrected[UPSET_DATA0+bank]),
        .data_uncorrectable(pulses.uncorrectable[UPSET_DATA0+bank]),
        .link_corrected(pulses.corrected[UPSET_LINK0+bank]),
        .link_uncorrectable(pulses.uncorrectable[UPSET_LINK0+bank]),
        .state_corrected(state_corrected[bank]),
        .state_uncorrectable(state_uncorrectable[bank])
    );

    assign bank_sweeping[bank] = bank_bus[bank].sweeping;
    assign bank_quarantined[bank] = bank_bus[bank].quarantined;
  end

  if (SCRUBBER) begin : g_scrubber
    khb_scrubber u_scrubber (
        .clk(clk),
        .rst_n(rst_n),
        .ready(ready),
        .time_bus(time_bus),
        .scrub_interval(active_config.scrub_interval),
        .index_bus(scrub_index),
        .bank_bus(bank_bus),
        .audit_bus(audit_bus)
    );
  end else begin : g_no_scrubber
    logic [NUM_BANKS-1:0] unused_bank_results;
    logic unused_audit;

    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      assign bank_bus[bank].scrub_data_valid = 1'b0;
      assign bank_bus[bank].scrub_data_entry = '0;
      assign bank_bus[bank].scrub_link_valid = 1'b0;
      assign bank_bus[bank].scrub_link_entry = '0;
      assign bank_bus[bank].scrub_rebuild = 1'b0;
      assign bank_bus[bank].scrub_quarantine = 1'b0;
      assign unused_bank_results[bank] = ^{
          bank_bus[bank].scrub_data_ready,
          bank_bus[bank].scrub_data_done,
          bank_bus[bank].scrub_data_corrected,
          bank_bus[bank].scrub_data_uncorrectable,
          bank_bus[bank].scrub_data_written,
          bank_bus[bank].scrub_link_ready,
          bank_bus[bank].scrub_link_done,
          bank_bus[bank].scrub_link_corrected,
          bank_bus[bank].scrub_link_uncorrectable,
          bank_bus[bank].scrub_link_written,
          bank_bus[bank].free_count
      };
    end

    assign scrub_index.read_request = 1'b0;
    assign scrub_index.read_slot = '0;
    assign scrub_index.write_request = 1'b0;
    assign scrub_index.write_slot = '0;
    assign scrub_index.write_select = '0;
    assign scrub_index.write_data = '0;

    assign audit_bus.reload_valid = 1'b0;
    assign audit_bus.reload_column = '0;
    assign audit_bus.reload_value = '0;
    assign unused_audit = ^{
        scrub_index.read_corrected,
        audit_bus.usage,
        audit_bus.shared,
        audit_bus.prefetch_count,
        audit_bus.take,
        audit_bus.take_column,
        audit_bus.take_bank,
        audit_bus.take_slot,
        audit_bus.release_clear,
        audit_bus.release_slot,
        audit_bus.release_lost,
        audit_bus.release_list_count,
        audit_bus.splice_count,
        audit_bus.held_count,
        audit_bus.held_return,
        audit_bus.return_valid,
        audit_bus.return_group,
        audit_bus.return_amount
    };
  end

  // state codewords found this cycle
  // The admission and bank counts come from registers, so this add stays short ahead of the
  // counter.
  always_comb begin
    state_corrected_sum = STATE_COUNT_W'(admission_state_corrected);
    state_uncorrectable_sum = STATE_COUNT_W'(admission_state_uncorrectable);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      state_corrected_sum += STATE_COUNT_W'(state_corrected[bank]);
      state_uncorrectable_sum += STATE_COUNT_W'(state_uncorrectable[bank]);
    end
  end

  assign pulses.state_corrected = state_corrected_sum;
  assign pulses.state_uncorrectable = state_uncorrectable_sum;

  khb_release u_release (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .time_bus(time_bus),
      .index_bus(release_index),
      .bank_bus(bank_bus),
      .usage_bus(usage_bus),
      .audit_bus(audit_bus),
      .gate_bus(gate_bus)
  );

  khb_trigger_matcher #(
      .TRIPLICATE(TRIPLICATE)
  ) u_matcher (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .time_bus(time_bus),
      .active_config(active_config),
      .trigger_valid(trigger_valid),
      .trigger_tag(trigger_tag),
      .index_bus(reader_index),
      .bank_bus(bank_bus),
      .event_bus(event_bus),
      .gate_bus(gate_bus),
      .trigger_accepted(pulses.trigger_accepted),
      .trigger_lost(pulses.trigger_lost),
      .event_sent(pulses.event_sent),
      .run_cap_drop(pulses.run_cap_drop),
      .buffer_corrected(pulses.buffer_corrected),
      .buffer_uncorrectable(pulses.buffer_uncorrectable),
      .queue_corrected(pulses.queue_corrected),
      .queue_uncorrectable(pulses.queue_uncorrectable)
  );

  // no crossing is lost, because a copy that outlives its slot is held
  assign pulses.crossing_lost = 1'b0;

  khb_output u_output (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .event_bus(event_bus),
      .service_bus(service_bus),
      .out_valid(out_valid),
      .out_channel(out_channel),
      .out_data(out_data),
      .out_credit_event(out_credit_event),
      .out_credit_service(out_credit_service),
      .credit_error(pulses.credit_error)
  );

  khb_service u_service (
      .clk(clk),
      .rst_n(rst_n),
      .reply_bus(reply_bus),
      .report_request(report_request),
      .report_address(report_address),
      .report_data(report_data),
      .service_bus(service_bus)
  );

  khb_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .time_bus(time_bus),
      .ready(ready),
      .bank_quarantined(bank_quarantined),
      .pulses(pulses),
      .active_config(active_config),
      .next_config(next_config),
      .reply_bus(reply_bus),
      .report_request(report_request),
      .report_address(report_address),
      .report_data(report_data)
  );

endmodule
