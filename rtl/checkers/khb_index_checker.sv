module khb_index_checker
  import khb_pkg::*;
#(
    localparam int NUM_CLIENTS = 4,
    localparam int CLIENT_RELEASE = 1,
    localparam int CLIENT_W = $clog2(NUM_CLIENTS)
) (
    input logic clk,
    input logic rst_n,
    input logic clearing,
    input logic [CROSSING_W-1:0] write_ptr,
    input logic [CROSSING_W-1:0] expiry_ptr,
    input logic [CROSSING_W-1:0] trigger_ptr,
    input logic [PHASE_W-1:0] frame_phase,
    input logic [NUM_CLIENTS-1:0] read_request,
    input logic [NUM_CLIENTS-1:0][CROSSING_W-1:0] read_slot,
    input logic [NUM_CLIENTS-1:0] read_grant,
    input logic [NUM_CLIENTS-1:0] read_valid,
    input logic [NUM_CLIENTS-1:0] write_request,
    input logic [NUM_CLIENTS-1:0][CROSSING_W-1:0] write_slot,
    input slot_select_t [NUM_CLIENTS-1:0] write_select,
    input logic [CLIENT_W-1:0] stage3_client,
    input logic write_valid,
    input logic [CROSSING_W-1:0] write_slot_now,
    input slot_select_t write_select_now,
    input slot_t presented_data,
    input slot_select_t presented_uncorrectable,
    input logic [CROSSING_W-1:0] stage2_slot,
    input logic store_valid,
    input logic [CROSSING_W-1:0] store_slot,
    input slot_select_t store_select,
    input slot_t store_data
);

  localparam int CLIENT_ADMISSION = 0;
  localparam int CLIENT_READER = 2;
  localparam int CLIENT_SCRUB = 3;
  localparam int HISTORY_DEPTH = 3;
  localparam logic [PHASE_W-1:0] RELEASE_PHASE = PHASE_W'(SETTLE_PHASE);
  localparam logic [PHASE_W-1:0] READER_PHASE = PHASE_W'(SETTLE_PHASE + 1);
  localparam logic [PHASE_W-1:0] CATCH_UP = PHASE_W'(CATCH_UP_PHASE);

  // A check that looks back n cycles waits until rst_n has been high for n cycles, because the
  // read stages still show the state from before the reset during a reset cycle.
  logic [2:0] running;

  always_ff @(posedge clk) begin
    running <= {running[1:0], rst_n};
  end

  // zero write-back of a slot that held no crossing when the scrubber was presented it
  logic scrub_presented_unused;
  logic scrub_zero_request;
  logic scrub_zero_store;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_presented_unused <= 1'b0;
    end else begin
      scrub_presented_unused <= read_valid[CLIENT_SCRUB] &&
          crossing_offset(stage2_slot, expiry_ptr) > crossing_offset(write_ptr, expiry_ptr);
    end
  end

  assign scrub_zero_request = scrub_presented_unused && write_select[CLIENT_SCRUB] == '1;
  assign scrub_zero_store = write_valid && stage3_client == CLIENT_W'(CLIENT_SCRUB) &&
      scrub_zero_request && store_data == '0;

  logic admission_frame;
  logic catch_up;

  assign admission_frame = frame_phase != RELEASE_PHASE && frame_phase != READER_PHASE;
  assign catch_up = !clearing && frame_phase == CATCH_UP && read_request[CLIENT_READER] &&
      CROSSING_W'(trigger_ptr - read_slot[CLIENT_READER]) >= CROSSING_W'(CATCH_UP_DISTANCE);

  // frame
  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_grant));

  grant_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) (read_grant & ~read_request) == '0);

  no_grant_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) clearing |-> read_grant == '0);

  admission_only_in_own_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_grant[CLIENT_ADMISSION] |-> admission_frame);

  admission_cycle_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clearing && admission_frame && !catch_up && read_request[CLIENT_ADMISSION] |->
      read_grant[CLIENT_ADMISSION]);

  catch_up_cycle_served :
  assert property (@(posedge clk) disable iff (!rst_n) catch_up |-> read_grant[CLIENT_READER]);

  admission_yields_catch_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      catch_up |-> !read_request[CLIENT_ADMISSION]);

  release_cycle_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clearing && frame_phase == RELEASE_PHASE && read_request[CLIENT_RELEASE] |->
      read_grant[CLIENT_RELEASE]);

  reader_cycle_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clearing && frame_phase == READER_PHASE && read_request[CLIENT_READER] |->
      read_grant[CLIENT_READER]);

  idle_cycle_passed_on :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clearing && !(admission_frame && !catch_up && read_request[CLIENT_ADMISSION]) &&
      (read_request & ~(NUM_CLIENTS'(1) << CLIENT_ADMISSION)) != '0 |-> read_grant != '0);

  // read and write timing per client
  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_client
    data_two_after_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_grant[client] |-> ##2 read_valid[client]);

    no_data_without_grant :
    assert property (@(posedge clk) disable iff (!rst_n || !(&running[1:0]))
        read_valid[client] |-> $past(
        read_grant[client], 2
    ));

    write_three_after_read :
    assert property (@(posedge clk) disable iff (!rst_n || !(&running))
        write_request[client] |-> $past(
        read_grant[client], 3
    ) && write_slot[client] == $past(
        read_slot[client], 3
    ));

    if (client != CLIENT_RELEASE) begin : g_modify
      uncorrectable_never_rewritten :
      assert property (@(posedge clk) disable iff (!rst_n || !running[0])
          write_request[client] && !(client == CLIENT_SCRUB && scrub_zero_request) |->
          (write_select[client] & $past(
          presented_uncorrectable
      )) == '0);
    end
  end

  logic unused_release_select;

  assign unused_release_select = ^write_select[CLIENT_RELEASE];

  // reference copy of every slot as written
  slot_t shadow[NUM_SLOTS];
  slot_t expected;

  always_ff @(posedge clk) begin
    if (store_valid) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (store_select.list[bank]) begin
          shadow[store_slot].list[bank] <= store_data.list[bank];
        end
      end
      if (store_select.column_count) begin
        shadow[store_slot].column_count <= store_data.column_count;
      end
      if (store_select.drop_mask) begin
        shadow[store_slot].drop_mask <= store_data.drop_mask;
      end
    end
  end

  // the write of the presenting cycle counts as done
  always_comb begin
    expected = shadow[stage2_slot];
    if (store_valid && store_slot == stage2_slot) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (store_select.list[bank]) begin
          expected.list[bank] = store_data.list[bank];
        end
      end
      if (store_select.column_count) begin
        expected.column_count = store_data.column_count;
      end
      if (store_select.drop_mask) begin
        expected.drop_mask = store_data.drop_mask;
      end
    end
  end

  // A case that deposits an upset no decoder can see sets this plusarg, because such a word
  // reads back a value that was never written. Detected upsets keep every check.
  bit undetected_upsets;

  initial undetected_upsets = $test$plusargs("khb_undetected_upsets");

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_list
    list_matches_writes :
    assert property (@(posedge clk) disable iff (!rst_n || undetected_upsets)
        read_valid != '0 && !presented_uncorrectable.list[bank] |->
        presented_data.list[bank] == expected.list[bank]);
  end

  counts_match_writes :
  assert property (@(posedge clk) disable iff (!rst_n || undetected_upsets)
      read_valid != '0 && !presented_uncorrectable.column_count |->
      presented_data.column_count == expected.column_count);

  drop_mask_matches_writes :
  assert property (@(posedge clk) disable iff (!rst_n || undetected_upsets)
      read_valid != '0 && !presented_uncorrectable.drop_mask |->
      presented_data.drop_mask == expected.drop_mask);

  // The scrub checks below wait for the first reset, because the write stage is not defined
  // before the testbench drives rst_n.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // stores by other clients in the last three cycles
  logic scrub_store;
  logic [HISTORY_DEPTH-1:0] history_valid;
  logic [HISTORY_DEPTH-1:0] history_zero;
  logic [HISTORY_DEPTH-1:0][CROSSING_W-1:0] history_slot;
  slot_select_t [HISTORY_DEPTH-1:0] history_select;
  slot_select_t newer_select;
  slot_select_t newer_written;

  assign scrub_store = write_valid && stage3_client == CLIENT_W'(CLIENT_SCRUB);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_valid <= '0;
    end else begin
      history_valid <= {history_valid[HISTORY_DEPTH-2:0], store_valid && !scrub_store};
    end
  end

  always_ff @(posedge clk) begin
    history_slot   <= {history_slot[HISTORY_DEPTH-2:0], store_slot};
    history_zero   <= {history_zero[HISTORY_DEPTH-2:0], store_data == '0};
    history_select <= {history_select[HISTORY_DEPTH-2:0], store_select};
  end

  // A store in the grant cycle counts as newer, because the ram read of that cycle returns the
  // old word.
  always_comb begin
    newer_select  = '0;
    newer_written = '0;
    for (int age = 0; age < HISTORY_DEPTH; age++) begin
      if (history_valid[age] && history_slot[age] == write_slot_now) begin
        newer_select = newer_select | history_select[age];
        if (!history_zero[age]) begin
          newer_written = newer_written | history_select[age];
        end
      end
    end
  end

  // slot presented to the scrub one cycle before its write
  logic scrub_presented;
  slot_select_t scrub_presented_uncorrectable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_presented <= 1'b0;
    end else begin
      scrub_presented <= read_valid[CLIENT_SCRUB];
    end
  end

  always_ff @(posedge clk) begin
    scrub_presented_uncorrectable <= presented_uncorrectable;
  end

  // scrub write-back
  scrub_keeps_newer_writes :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      scrub_store && !scrub_zero_store |-> (write_select_now & newer_select) == '0);

  // the zero write of an unused slot may only repeat a newer clear
  scrub_zero_keeps_newer_writes :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      scrub_zero_store |-> (write_select_now & newer_written) == '0);

  scrub_skips_uncorrectable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      scrub_store |-> scrub_presented &&
      (scrub_zero_store || (write_select_now & scrub_presented_uncorrectable) == '0));

endmodule

bind khb_crossing_index khb_index_checker u_checker (
    .*,
    .write_ptr  (time_bus.write_ptr),
    .expiry_ptr (time_bus.expiry_ptr),
    .trigger_ptr(time_bus.trigger_ptr)
);
