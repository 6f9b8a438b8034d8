module khb_plan_cover
  import khb_pkg::*;
#(
    parameter bit SCRUBBER = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic ready,
    input logic [NUM_COLUMNS-1:0] column_valid,
    input logic trigger_valid,
    input logic out_credit_event,
    input logic out_credit_service,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic [WINDOW_W-1:0] window_less_one,
    input logic [NUM_COLUMNS-1:0][QUOTA_W-1:0] quota,
    input logic [NUM_BANKS-1:0] bank_quarantined,
    input logic [NUM_BANKS-1:0] bank_sweeping
);

  // The simulator can see a clock edge at time zero, before the testbench drives reset, so
  // the points count once a reset has been seen.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(PHASES - 1);

  // Internal signals are reached by upward names from the bound instance in khb_top.
  logic [PHASE_W-1:0] phase;
  logic [CROSSING_W-1:0] write_ptr;
  logic [CROSSING_W-1:0] trigger_ptr;
  logic [CROSSING_W-1:0] expiry_ptr;
  logic expiry_advance;
  logic trigger_accept;
  logic [NUM_COLUMNS-1:0] fifo_empty;
  logic [TRIGGER_INDEX_W:0] queue_count;
  logic word_waiting;
  logic [USAGE_W-1:0] shared;
  logic [USAGE_W-1:0] pool_capacity;
  logic service_share_taken;

  assign phase = time_bus.phase;
  assign write_ptr = time_bus.write_ptr;
  assign trigger_ptr = time_bus.trigger_ptr;
  assign expiry_ptr = time_bus.expiry_ptr;
  assign expiry_advance = time_bus.expiry_advance;
  assign trigger_accept = u_matcher.trigger_accept;
  assign fifo_empty = u_ingress.fifo_empty;
  assign queue_count = u_matcher.queue_count;
  assign word_waiting = event_bus.valid || service_bus.valid;
  assign shared = u_admission.shared;
  assign pool_capacity = u_admission.pool_capacity;
  assign service_share_taken = u_output.both_eligible && u_output.take_service;

  // history
  logic rst_n_before;
  logic ready_before;
  logic [CROSSING_W-1:0] write_before;
  logic [CROSSING_W-1:0] trigger_before;
  logic [CROSSING_W-1:0] expiry_before;
  logic [NUM_COLUMNS-1:0][QUOTA_W-1:0] quota_before;

  always_ff @(posedge clk) begin
    rst_n_before   <= rst_n;
    ready_before   <= ready;
    write_before   <= write_ptr;
    trigger_before <= trigger_ptr;
    expiry_before  <= expiry_ptr;
    quota_before   <= quota;
  end

  // trigger in the last cycle before its crossing falls behind the trigger pointer
  logic late_armed;
  logic late_passed;
  logic [CROSSING_W-1:0] late_crossing;
  logic late_released;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_armed  <= 1'b0;
      late_passed <= 1'b0;
    end else if (trigger_accept && phase == LAST_PHASE) begin
      late_armed <= 1'b1;
      late_passed <= 1'b0;
      late_crossing <= trigger_ptr;
    end else if (late_armed) begin
      late_armed  <= 1'b0;
      late_passed <= trigger_ptr != late_crossing;
    end else if (late_released) begin
      late_passed <= 1'b0;
    end
  end

  assign late_released = late_passed && ready && expiry_advance && expiry_ptr == late_crossing;

  // previous accepted trigger
  logic previous_valid;
  logic [CROSSING_W-1:0] previous_crossing;
  logic [WINDOW_W-1:0] previous_window_less_one;
  logic overlapping_back_to_back;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous_valid <= 1'b0;
    end else if (trigger_accept) begin
      previous_valid <= 1'b1;
      previous_crossing <= trigger_ptr;
      previous_window_less_one <= window_less_one;
    end
  end

  assign overlapping_back_to_back = trigger_accept && previous_valid &&
      trigger_ptr == previous_crossing + 1'b1 && previous_window_less_one != '0;

  // pointer wraps after the write pointer has wrapped once since reset
  logic write_wrapped;
  logic write_wrap;

  assign write_wrap = ready && write_ptr < write_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_wrapped <= 1'b0;
    end else if (write_wrap) begin
      write_wrapped <= 1'b1;
    end
  end

  // quarantine causes and rebuilds per bank
  logic [NUM_BANKS-1:0] admission_list;
  logic [NUM_BANKS-1:0] release_list;
  logic [NUM_BANKS-1:0] reader_list;
  logic [NUM_BANKS-1:0] walk_link;
  logic [NUM_BANKS-1:0] pop_link;
  logic [NUM_BANKS-1:0] scrub_link;
  logic [NUM_BANKS-1:0] free_list_register;
  logic [NUM_BANKS-1:0] scrubbed_slot;
  logic [NUM_BANKS-1:0] free_count_mismatch;
  logic [NUM_BANKS-1:0] rebuild_start;
  logic [NUM_BANKS-1:0] rebuild_end;
  logic [NUM_BANKS-1:0] rebuilding;
  logic [NUM_BANKS-1:0] link_read_before;
  logic [NUM_BANKS-1:0] link_pop_before;
  logic [NUM_BANKS-1:0] link_scrub_before;
  logic [NUM_BANKS-1:0] in_service;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_cause
    assign in_service[bank] = !bank_quarantined[bank] && !bank_sweeping[bank];

    // link port stage one, seen one cycle later with its decoded word
    always_ff @(posedge clk) begin
      link_read_before[bank]  <= g_bank[bank].u_bank.link1_read;
      link_pop_before[bank]   <= g_bank[bank].u_bank.link1_pop;
      link_scrub_before[bank] <= g_bank[bank].u_bank.link1_scrub;
    end

    assign admission_list[bank] = in_service[bank] && bank_bus[bank].admission_quarantine;
    assign release_list[bank] = in_service[bank] && bank_bus[bank].release_quarantine;
    assign reader_list[bank] = in_service[bank] && bank_bus[bank].reader_quarantine;
    assign walk_link[bank] = in_service[bank] && g_bank[bank].u_bank.link_error_found &&
        link_read_before[bank];
    assign pop_link[bank] = in_service[bank] && g_bank[bank].u_bank.link_error_found &&
        link_pop_before[bank];
    assign scrub_link[bank] = in_service[bank] && g_bank[bank].u_bank.link_error_found &&
        link_scrub_before[bank];
    assign free_list_register[bank] = in_service[bank] && g_bank[bank].u_bank.state_error_found;
    assign rebuild_start[bank] = g_bank[bank].u_bank.rebuild_start;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rebuilding[bank] <= 1'b0;
      end else if (rebuild_start[bank]) begin
        rebuilding[bank] <= 1'b1;
      end else if (rebuild_end[bank]) begin
        rebuilding[bank] <= 1'b0;
      end
    end

    assign rebuild_end[bank] = rebuilding[bank] && g_bank[bank].u_bank.sweep_last;
  end

  if (SCRUBBER) begin : g_scrubber_cause
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      assign scrubbed_slot[bank] = in_service[bank] && g_scrubber.u_scrubber.slot_quarantine[bank];
      assign free_count_mismatch[bank] = in_service[bank] &&
          g_scrubber.u_scrubber.bank_mismatch[bank];
    end
  end else begin : g_no_scrubber_cause
    assign scrubbed_slot = '0;
    assign free_count_mismatch = '0;
  end

  // requirements corner cases
  trigger_on_expiring_crossing :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) late_released);

  back_to_back_overlapping_windows :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) overlapping_back_to_back);

  write_pointer_wrap :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) write_wrap);

  trigger_pointer_wrap :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ready && write_wrapped && trigger_ptr < trigger_before);

  expiry_pointer_wrap :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ready && write_wrapped && expiry_ptr < expiry_before);

  quota_change_pool_full :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ready && quota != quota_before && shared >= pool_capacity);

  // reset in mid-traffic, counted in the first cycle of reset
  reset_with_column_record :
  cover property (@(posedge clk) disable iff (!reset_seen)
      !rst_n && rst_n_before && ready && !(&fifo_empty));

  reset_with_trigger_queued :
  cover property (@(posedge clk) disable iff (!reset_seen)
      !rst_n && rst_n_before && ready && queue_count != '0);

  reset_with_word_waiting :
  cover property (@(posedge clk) disable iff (!reset_seen)
      !rst_n && rst_n_before && ready && word_waiting);

  // every port in the first cycle after reset ends
  after_reset_column :
  cover property (@(posedge clk) disable iff (!reset_seen)
      rst_n && !rst_n_before && (|column_valid));

  after_reset_trigger :
  cover property (@(posedge clk) disable iff (!reset_seen) rst_n && !rst_n_before && trigger_valid);

  after_reset_output_credit :
  cover property (@(posedge clk) disable iff (!reset_seen)
      rst_n && !rst_n_before && (out_credit_event || out_credit_service));

  after_reset_apb :
  cover property (@(posedge clk) disable iff (!reset_seen)
      rst_n && !rst_n_before && psel && penable && pready);

  // every port in the first cycle with ready high
  ready_rise_column :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ready && !ready_before && (|column_valid));

  ready_rise_trigger :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ready && !ready_before && trigger_valid);

  ready_rise_output_credit :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ready && !ready_before && (out_credit_event || out_credit_service));

  ready_rise_apb :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ready && !ready_before && psel && penable && pready);

  // both channels backlogged
  service_share_taken_cover :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) service_share_taken);

  // quarantine causes, rebuild start and end
  quarantine_admission_list_word :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) |admission_list);

  quarantine_release_list_word :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) |release_list);

  quarantine_reader_list_word :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) |reader_list);

  quarantine_walk_link_word :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) |walk_link);

  quarantine_pop_link_word :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) |pop_link);

  quarantine_scrub_link_word :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) |scrub_link);

  quarantine_free_list_register :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) |free_list_register);

  quarantine_scrubbed_slot :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) |scrubbed_slot);

  quarantine_free_count_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) |free_count_mismatch);

  rebuild_started :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) |rebuild_start);

  rebuild_ended :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) |rebuild_end);

endmodule

bind khb_top khb_plan_cover #(
    .SCRUBBER(SCRUBBER)
) u_plan_cover (
    .clk(clk),
    .rst_n(rst_n),
    .ready(ready),
    .column_valid(column_valid),
    .trigger_valid(trigger_valid),
    .out_credit_event(out_credit_event),
    .out_credit_service(out_credit_service),
    .psel(psel),
    .penable(penable),
    .pready(pready),
    .window_less_one(active_config.window_less_one),
    .quota(active_config.quota),
    .bank_quarantined(bank_quarantined),
    .bank_sweeping(bank_sweeping)
);
