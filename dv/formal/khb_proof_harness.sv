module khb_proof_harness
  import khb_pkg::*;
#(
    parameter bit TRIPLICATE = 1'b1,
    localparam int RUN_POINTER_W = RUN_INDEX_W + 1,
    localparam int BUFFER_POINTER_W = EVENT_INDEX_W + 1,
    localparam int EVENT_DATA_W = 1 + COLUMN_W + RECORD_W,
    localparam int EVENT_CODE_W = EVENT_DATA_W + secded_check_width(EVENT_DATA_W),
    localparam int RUN_DATA_W = EVENT_COUNT_W + NUM_COLUMNS + 1,
    localparam int RUN_CODE_W = RUN_DATA_W + secded_check_width(RUN_DATA_W),
    localparam int CAP_CODE_W = 3
) (
    input  logic clk,
    input  logic rst_n,
    output logic ready,

    // timebase
    input logic [CROSSING_W-1:0] latency_next,
    output logic [PHASE_W-1:0] phase,
    output logic [CROSSING_W-1:0] write_ptr,
    output logic [CROSSING_W-1:0] trigger_ptr,
    output logic [CROSSING_W-1:0] expiry_ptr,
    output logic pointer_disagree,

    // admission
    input config_t active_config,
    input logic record_valid,
    input column_record_t record_data,
    output logic record_ready,
    output logic [NUM_COLUMNS-1:0] refused,
    output logic [NUM_COLUMNS-1:0] late,
    input logic usage_reload_valid,
    input logic [COLUMN_W-1:0] usage_reload_column,
    input logic [USAGE_W-1:0] usage_reload_value,

    // bank walkers of the scrubber
    input logic walkers_enabled,

    // release gate from the matcher
    input logic release_ready,
    input logic release_hold,
    input logic [CROSSING_W-1:0] release_crossing,
    output logic hold_taken,
    input logic finish_held,
    output logic held_valid,
    output logic held_ready,

    // crossing reader, run table side
    input logic [CROSSING_W-1:0] closed_limit,
    input logic [RUN_POINTER_W-1:0] run_head,
    input logic [RUN_INDEX_W-1:0] copy_index,
    output logic [RUN_POINTER_W-1:0] fetch_run,
    input logic [CROSSING_W-1:0] fetch_crossing,
    input logic [CAP_CODE_W-1:0] fetch_cap_code,
    output logic [RUN_INDEX_W-1:0] stage_index,
    input logic [CROSSING_W-1:0] stage_crossing,
    input logic [CAP_CODE_W-1:0] stage_cap_code,
    output logic run_done,
    output logic [BUFFER_POINTER_W-1:0] run_start,
    output logic [BUFFER_POINTER_W-1:0] next_run_start,
    input logic [BUFFER_POINTER_W-1:0] buffer_tail,
    output logic [BUFFER_POINTER_W-1:0] buffer_head,
    output logic buffer_write,
    output logic [EVENT_INDEX_W-1:0] buffer_write_address,
    output logic [EVENT_CODE_W-1:0] buffer_write_codeword,
    output logic run_write,
    output logic [RUN_INDEX_W-1:0] run_write_address,
    output logic [RUN_CODE_W-1:0] run_write_codeword,
    output logic run_cap_drop,
    output logic store_corrected,
    output logic store_uncorrectable,

    // bank state and error pulses
    output logic [NUM_BANKS-1:0] bank_quarantined,
    output logic [NUM_BANKS-1:0][ENTRY_W:0] bank_free_count,
    output logic [NUM_BANKS-1:0] data_corrected,
    output logic [NUM_BANKS-1:0] data_uncorrectable,
    output logic [NUM_BANKS-1:0] link_corrected,
    output logic [NUM_BANKS-1:0] link_uncorrectable,
    output logic [NUM_BANKS-1:0][BANK_STATE_COUNT_W-1:0] state_corrected,
    output logic [NUM_BANKS-1:0][BANK_STATE_COUNT_W-1:0] state_uncorrectable,
    output logic [ADMISSION_STATE_COUNT_W-1:0] admission_state_corrected,
    output logic [ADMISSION_STATE_COUNT_W-1:0] admission_state_uncorrectable,
    output logic index_corrected,
    output logic index_uncorrectable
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

  localparam int SCRUB_INTERVAL_W = $bits(active_config.scrub_interval);

  logic index_clearing;
  logic [NUM_BANKS-1:0] bank_sweeping;

  // stop here when the package was read without KHB_PROOF_SIZE
  if (NUM_BANKS != 2 || BANK_DEPTH != 16) begin : g_size_check
    $error("khb_proof_harness expects 2 banks of 16 entries");
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready <= 1'b0;
    end else begin
      ready <= !index_clearing && !(|bank_sweeping);
    end
  end

  assign phase = time_bus.phase;
  assign write_ptr = time_bus.write_ptr;
  assign trigger_ptr = time_bus.trigger_ptr;
  assign expiry_ptr = time_bus.expiry_ptr;

  assign record_bus.valid = record_valid;
  assign record_bus.data = record_data;
  assign record_ready = record_bus.ready;

  assign audit_bus.reload_valid = usage_reload_valid;
  assign audit_bus.reload_column = usage_reload_column;
  assign audit_bus.reload_value = usage_reload_value;

  assign gate_bus.release_ready = release_ready;
  assign gate_bus.release_hold = release_hold;
  assign gate_bus.release_crossing = release_crossing;
  assign hold_taken = gate_bus.hold_taken;
  assign held_valid = gate_bus.held_valid;
  assign held_ready = gate_bus.held_ready;

  khb_timebase #(
      .TRIPLICATE(TRIPLICATE)
  ) u_timebase (
      .clk(clk),
      .rst_n(rst_n),
      .latency_next(latency_next),
      .time_bus(time_bus),
      .pointer_disagree(pointer_disagree)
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
      .refused(refused),
      .late(late),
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
      .corrected(index_corrected),
      .uncorrectable(index_uncorrectable)
  );

  // no index walker in the harness
  assign scrub_index.read_request = 1'b0;
  assign scrub_index.read_slot = '0;
  assign scrub_index.write_request = 1'b0;
  assign scrub_index.write_slot = '0;
  assign scrub_index.write_select = '0;
  assign scrub_index.write_data = '0;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    khb_bank u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .bank_bus(bank_bus[bank]),
        .data_corrected(data_corrected[bank]),
        .data_uncorrectable(data_uncorrectable[bank]),
        .link_corrected(link_corrected[bank]),
        .link_uncorrectable(link_uncorrectable[bank]),
        .state_corrected(state_corrected[bank]),
        .state_uncorrectable(state_uncorrectable[bank])
    );

    assign bank_sweeping[bank] = bank_bus[bank].sweeping;
    assign bank_quarantined[bank] = bank_bus[bank].quarantined;
    assign bank_free_count[bank] = bank_bus[bank].free_count;

    // walkers wired as in the scrubber, without the index walker, audit and rebuild
    logic data_request;
    logic [ENTRY_W-1:0] data_entry;
    logic link_request;
    logic [ENTRY_W-1:0] link_entry;

    khb_scrub_walker #(
        .DEPTH(BANK_DEPTH),
        .INTERVAL_W(SCRUB_INTERVAL_W)
    ) u_data_walker (
        .clk(clk),
        .rst_n(rst_n),
        .enable(ready && walkers_enabled),
        .interval(active_config.scrub_interval),
        .start_hold(1'b0),
        .request(data_request),
        .grant(data_request && bank_bus[bank].scrub_data_ready),
        .address(data_entry),
        .passes()
    );

    khb_scrub_walker #(
        .DEPTH(BANK_DEPTH),
        .INTERVAL_W(SCRUB_INTERVAL_W)
    ) u_link_walker (
        .clk(clk),
        .rst_n(rst_n),
        .enable(ready && walkers_enabled),
        .interval(active_config.scrub_interval),
        .start_hold(1'b0),
        .request(link_request),
        .grant(link_request && bank_bus[bank].scrub_link_ready),
        .address(link_entry),
        .passes()
    );

    assign bank_bus[bank].scrub_data_valid = data_request;
    assign bank_bus[bank].scrub_data_entry = data_entry;
    assign bank_bus[bank].scrub_link_valid = link_request;
    assign bank_bus[bank].scrub_link_entry = link_entry;
    assign bank_bus[bank].scrub_rebuild = 1'b0;
    assign bank_bus[bank].scrub_quarantine = 1'b0;
  end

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

  // crossing reader with its bank and index ports wired as in the matcher
  logic [NUM_BANKS-1:0] bank_read_valid;
  logic [NUM_BANKS-1:0][ENTRY_W-1:0] bank_read_entry;
  logic [NUM_BANKS-1:0] bank_read_ready;
  record_t [NUM_BANKS-1:0] bank_response_record;
  logic [NUM_BANKS-1:0] bank_response_record_error;
  link_t [NUM_BANKS-1:0] bank_response_link;
  logic [NUM_BANKS-1:0] bank_response_link_error;
  logic [NUM_BANKS-1:0] bank_reader_quarantine;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_reader_bank
    assign bank_bus[bank].read_valid = bank_read_valid[bank];
    assign bank_bus[bank].read_entry = bank_read_entry[bank];
    assign bank_bus[bank].reader_quarantine = bank_reader_quarantine[bank];
    assign bank_read_ready[bank] = bank_bus[bank].read_ready;
    assign bank_response_record[bank] = bank_bus[bank].response_record;
    assign bank_response_record_error[bank] = bank_bus[bank].response_record_error;
    assign bank_response_link[bank] = bank_bus[bank].response_link;
    assign bank_response_link_error[bank] = bank_bus[bank].response_link_error;
  end

  logic index_read_request;
  logic [CROSSING_W-1:0] index_read_slot;

  assign reader_index.read_request = index_read_request;
  assign reader_index.read_slot = index_read_slot;
  assign reader_index.write_request = 1'b0;
  assign reader_index.write_slot = '0;
  assign reader_index.write_select = '0;
  assign reader_index.write_data = '0;

  khb_crossing_reader u_reader (
      .clk(clk),
      .rst_n(rst_n),
      .write_ptr(time_bus.write_ptr),
      .expiry_ptr(time_bus.expiry_ptr),
      .closed_limit(closed_limit),
      .run_head(run_head),
      .copy_index(copy_index),
      .fetch_run(fetch_run),
      .fetch_crossing(fetch_crossing),
      .fetch_cap_code(fetch_cap_code),
      .stage_index(stage_index),
      .stage_crossing(stage_crossing),
      .stage_cap_code(stage_cap_code),
      .run_done(run_done),
      .run_start(run_start),
      .next_run_start(next_run_start),
      .buffer_tail(buffer_tail),
      .buffer_head(buffer_head),
      .index_read_request(index_read_request),
      .index_read_slot(index_read_slot),
      .index_read_grant(reader_index.read_grant),
      .index_read_valid(reader_index.read_valid),
      .index_read_data(reader_index.read_data),
      .index_read_uncorrectable(reader_index.read_uncorrectable),
      .bank_read_valid(bank_read_valid),
      .bank_read_entry(bank_read_entry),
      .bank_read_ready(bank_read_ready),
      .bank_response_record(bank_response_record),
      .bank_response_record_error(bank_response_record_error),
      .bank_response_link(bank_response_link),
      .bank_response_link_error(bank_response_link_error),
      .bank_reader_quarantine(bank_reader_quarantine),
      .buffer_write(buffer_write),
      .buffer_write_address(buffer_write_address),
      .buffer_write_codeword(buffer_write_codeword),
      .run_write(run_write),
      .run_write_address(run_write_address),
      .run_write_codeword(run_write_codeword),
      .finish_held(finish_held),
      .held_valid(gate_bus.held_valid),
      .held_ready(gate_bus.held_ready),
      .held_list(gate_bus.held_list),
      .held_list_bad(gate_bus.held_list_bad),
      .held_counts(gate_bus.held_counts),
      .held_counts_bad(gate_bus.held_counts_bad),
      .run_cap_drop(run_cap_drop),
      .store_corrected(store_corrected),
      .store_uncorrectable(store_uncorrectable)
  );

endmodule
