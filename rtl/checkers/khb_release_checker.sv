module khb_release_checker
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ready,
    input logic start,
    input logic data_stage,
    input logic read_valid,
    input logic [CROSSING_W-1:0] read_slot,
    input logic write_request,
    input logic [CROSSING_W-1:0] write_slot,
    input logic expiry_advance,
    input logic [CROSSING_W-1:0] expiry_ptr,
    input logic [CROSSING_W-1:0] trigger_ptr,
    input logic usage_valid,
    input logic [RELEASE_GROUP_W-1:0] usage_group,
    input slot_t read_data,
    input slot_select_t read_uncorrectable,
    input logic [NUM_BANKS-1:0] splice_valid,
    input logic audit_clear,
    input logic [CROSSING_W-1:0] audit_slot,
    input logic audit_lost,
    input logic [NUM_BANKS-1:0][LIST_COUNT_W-1:0] audit_list_count,
    input logic [NUM_BANKS-1:0][LIST_COUNT_W-1:0] audit_splice_count,
    input logic return_valid,
    input logic [RELEASE_GROUP_W-1:0] return_group,
    input logic [RELEASE_GROUP-1:0][SLOT_COUNT_W-1:0] return_amount
);

  // The simulator can see a clock edge at time zero, before the testbench drives reset, so
  // the checks start once a reset has been seen.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int DEPTH = 3;
  localparam logic [RELEASE_GROUP_W-1:0] LAST_GROUP = RELEASE_GROUP_W'(RELEASE_GROUPS - 1);

  logic [DEPTH-1:0] started;
  logic [2:0][CROSSING_W-1:0] slot_history;
  logic data_before;
  logic usage_before;
  logic [RELEASE_GROUP_W-1:0] next_group;

  // The previous-cycle copies below have no reset, so the checks that read them wait for a cycle
  // with rst_n high.
  logic running;

  always_ff @(posedge clk) begin
    running <= rst_n;
  end

  // history of granted reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= '0;
    end else begin
      started <= {started[DEPTH-2:0], start};
    end
    slot_history <= {slot_history[1:0], read_slot};
    data_before  <= data_stage;
    usage_before <= usage_valid;
    next_group   <= usage_group + 1'b1;
  end

  // read, clear and advance of one release
  read_data_on_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) data_stage |-> read_valid);

  clear_three_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) write_request == started[2]);

  clear_of_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) write_request |-> write_slot == slot_history[2]);

  advance_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) started[2] |-> expiry_advance);

  advance_only_for_release :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      expiry_advance |-> started[2] || !ready);

  no_read_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !ready |-> !start);

  release_only_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      start |-> read_slot == expiry_ptr && expiry_ptr != trigger_ptr);

  // usage groups in order
  usage_group_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !running)
      usage_valid && usage_group == '0 |-> data_before);

  usage_group_next :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      usage_valid && usage_group != LAST_GROUP |=> usage_valid && usage_group == next_group);

  usage_group_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !running)
      usage_valid && usage_group != '0 |-> usage_before);

  // what the audit sees of a release
  logic unused_read;

  assign unused_read = ^{read_data.drop_mask, read_uncorrectable.list, read_uncorrectable.drop_mask};

  column_counts_t read_counts;
  logic read_lost;
  logic [NUM_BANKS-1:0][LIST_COUNT_W-1:0] read_lists;

  always_ff @(posedge clk) begin
    if (data_stage) begin
      read_counts <= read_data.column_count;
      read_lost   <= read_uncorrectable.column_count;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        read_lists[bank] <= read_data.list[bank].count;
      end
    end
  end

  audit_clear_with_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) audit_clear == write_request);

  audit_clear_of_written_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      audit_clear |-> audit_slot == write_slot);

  audit_clear_names_lists :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      audit_clear |-> audit_lost == read_lost && audit_list_count == read_lists);

  return_starts_at_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      audit_clear |-> return_valid == !audit_lost && return_group == '0);

  return_of_read_counts :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      return_valid |-> return_amount == read_counts[int'(return_group)*RELEASE_GROUP+:RELEASE_GROUP]);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    splice_count_while_waiting :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        audit_splice_count[bank] != '0 |->
        splice_valid[bank] && audit_splice_count[bank] == read_lists[bank]);
  end

endmodule

bind khb_release khb_release_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ready(ready),
    .start(start),
    .data_stage(data_stage),
    .read_valid(index_bus.read_valid),
    .read_slot(index_bus.read_slot),
    .write_request(index_bus.write_request),
    .write_slot(index_bus.write_slot),
    .expiry_advance(time_bus.expiry_advance),
    .expiry_ptr(time_bus.expiry_ptr),
    .trigger_ptr(time_bus.trigger_ptr),
    .usage_valid(usage_active),
    .usage_group(usage_group),
    .read_data(index_bus.read_data),
    .read_uncorrectable(index_bus.read_uncorrectable),
    .splice_valid(splice_pending),
    .audit_clear(audit_bus.release_clear),
    .audit_slot(audit_bus.release_slot),
    .audit_lost(audit_bus.release_lost),
    .audit_list_count(audit_bus.release_list_count),
    .audit_splice_count(audit_bus.splice_count),
    .return_valid(audit_bus.return_valid),
    .return_group(audit_bus.return_group),
    .return_amount(audit_bus.return_amount)
);
