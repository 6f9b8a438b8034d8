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
    input logic [PHASE_W-1:0] phase,
    input logic settle,
    input logic usage_valid,
    input logic [RELEASE_GROUP_W-1:0] usage_group,
    input slot_t read_data,
    input slot_select_t read_uncorrectable,
    input logic [NUM_BANKS-1:0] splice_valid,
    input logic [NUM_BANKS-1:0] splice_ready,
    input logic audit_clear,
    input logic [CROSSING_W-1:0] audit_slot,
    input logic audit_lost,
    input logic [NUM_BANKS-1:0][LIST_COUNT_W-1:0] audit_list_count,
    input logic [NUM_BANKS-1:0][LIST_COUNT_W-1:0] audit_splice_count,
    input logic return_valid,
    input logic [RELEASE_GROUP_W-1:0] return_group,
    input logic [RELEASE_GROUP-1:0][SLOT_COUNT_W-1:0] return_amount,
    input logic read_request,
    input logic release_valid,
    input logic [NUM_BANKS-1:0] splice_coming,
    input list_t [NUM_BANKS-1:0] splice_list,
    input logic [NUM_BANKS-1:0] bank_quarantined,
    input logic gate_ready,
    input logic gate_hold,
    input logic [CROSSING_W-1:0] gate_crossing,
    input logic hold_taken,
    input logic held_valid,
    input logic held_ready,
    input list_t [NUM_BANKS-1:0] held_list,
    input logic [NUM_BANKS-1:0] held_list_bad,
    input column_counts_t held_counts,
    input logic held_counts_bad,
    input logic [RUN_INDEX_W:0] held_count,
    input logic held_return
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

  localparam int DEPTH = 5;
  localparam logic [RELEASE_GROUP_W-1:0] LAST_GROUP = RELEASE_GROUP_W'(RELEASE_GROUPS - 1);
  localparam logic [PHASE_W-1:0] RETURN_PHASE = PHASE_W'(3);

  logic [DEPTH-1:0] started;
  logic [2:0] held_started;
  logic [1:0] returned;
  logic return_before;
  logic [2:0][CROSSING_W-1:0] slot_history;
  logic usage_before;
  logic [RELEASE_GROUP_W-1:0] next_group;

  // The previous-cycle copies below have no reset, so the checks that read them wait for a cycle
  // with rst_n high.
  logic running;

  always_ff @(posedge clk) begin
    running <= rst_n;
  end

  // history of granted reads and held returns
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= '0;
      held_started <= '0;
      returned <= '0;
    end else begin
      started <= {started[DEPTH-2:0], start};
      held_started <= {held_started[1:0], hold_taken};
      returned <= {returned[0], held_ready};
    end
    slot_history <= {slot_history[1:0], read_slot};
    usage_before <= usage_valid;
    next_group   <= usage_group + 1'b1;
  end

  assign return_before = returned[0];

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

  // usage groups in order, the first one after the read data of a release or at a held return
  logic load_before;

  always_ff @(posedge clk) begin
    load_before <= (data_stage && !held_started[1]) || held_ready;
  end

  usage_group_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !running)
      usage_valid && usage_group == '0 |-> load_before);

  usage_group_next :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      usage_valid && usage_group != LAST_GROUP |=> usage_valid && usage_group == next_group);

  usage_group_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !running)
      usage_valid && usage_group != '0 |-> usage_before);

  // what the audit sees of a release
  logic unused_read;

  assign unused_read = ^{read_data.drop_mask, read_uncorrectable.drop_mask};

  logic read_lost;
  logic [NUM_BANKS-1:0][LIST_COUNT_W-1:0] read_lists;
  column_counts_t loaded_counts;

  always_ff @(posedge clk) begin
    if (data_stage) begin
      read_lost <= read_uncorrectable.column_count;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        read_lists[bank] <= read_data.list[bank].count;
      end
    end
    if (data_stage && !held_started[1]) begin
      loaded_counts <= read_data.column_count;
    end else if (held_ready) begin
      loaded_counts <= held_counts;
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
      audit_clear && !held_started[2] |-> return_valid == !audit_lost && return_group == '0);

  return_of_loaded_counts :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      return_valid |->
      return_amount == loaded_counts[int'(return_group)*RELEASE_GROUP+:RELEASE_GROUP]);

  // lists waiting for their splice, one of a release and one of a held return per bank
  logic  [NUM_BANKS-1:0] release_load;
  logic  [NUM_BANKS-1:0] return_load;
  logic  [NUM_BANKS-1:0] release_waiting;
  logic  [NUM_BANKS-1:0] return_waiting;
  list_t [NUM_BANKS-1:0] release_kept;
  list_t [NUM_BANKS-1:0] return_kept;
  logic  [NUM_BANKS-1:0] release_taken;
  logic  [NUM_BANKS-1:0] return_taken;
  logic  [NUM_BANKS-1:0] offer_before;
  list_t [NUM_BANKS-1:0] offered_list;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      release_load[bank] = data_stage && !held_started[1] && !read_uncorrectable.list[bank] &&
          !bank_quarantined[bank] && read_data.list[bank].count != '0;
      return_load[bank] = held_ready && !held_list_bad[bank] && !bank_quarantined[bank] &&
          held_list[bank].count != '0;
      release_taken[bank] = splice_valid[bank] && splice_ready[bank] && release_waiting[bank] &&
          splice_list[bank] == release_kept[bank];
      return_taken[bank] = splice_valid[bank] && splice_ready[bank] && return_waiting[bank] &&
          !release_taken[bank] && splice_list[bank] == return_kept[bank];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_waiting <= '0;
      return_waiting  <= '0;
    end else begin
      release_waiting <= release_load | (release_waiting & ~release_taken);
      return_waiting  <= return_load | (return_waiting & ~return_taken);
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (release_load[bank]) begin
        release_kept[bank] <= read_data.list[bank];
      end
      if (return_load[bank]) begin
        return_kept[bank] <= held_list[bank];
      end
    end
    offer_before <= splice_valid & ~splice_ready;
    offered_list <= splice_list;
  end

  splice_offers_waiting_lists :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      splice_valid == (release_waiting | return_waiting));

  splice_coming_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      splice_coming == (release_waiting | return_waiting | release_load | return_load));

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    splice_of_waiting_list :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        splice_valid[bank] && splice_ready[bank] |-> release_taken[bank] || return_taken[bank]);

    splice_offer_kept :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !running)
        offer_before[bank] |-> splice_valid[bank] && splice_list[bank] == offered_list[bank]);

    release_list_not_overwritten :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        release_load[bank] |-> !release_waiting[bank]);

    return_list_not_overwritten :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        return_load[bank] |-> !return_waiting[bank]);

    splice_count_while_waiting :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        audit_splice_count[bank] ==
        (release_waiting[bank] ? release_kept[bank].count : '0) +
        (return_waiting[bank] ? return_kept[bank].count : '0));
  end

  // holds
  logic gate_for_expiry;

  assign gate_for_expiry = gate_crossing == expiry_ptr;

  hold_taken_only_with_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      hold_taken |-> start && gate_hold && gate_for_expiry);

  hold_whenever_copy_runs :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      start |-> hold_taken == !(gate_ready && gate_for_expiry));

  hold_returns_no_usage :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      held_started[1] |-> !release_valid);

  hold_clear_returns_nothing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      audit_clear && held_started[2] |-> !return_valid);

  // held returns
  logic [RUN_INDEX_W:0] held_total;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_total <= '0;
    end else begin
      held_total <= held_total + (RUN_INDEX_W + 1)'(hold_taken) - (RUN_INDEX_W + 1)'(held_ready);
    end
  end

  held_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) held_count == held_total);

  held_return_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) held_return == held_ready);

  held_ready_needs_offer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      held_ready |-> held_valid && ready && held_total != '0);

  logic returned_counts_bad;

  always_ff @(posedge clk) begin
    if (held_ready) begin
      returned_counts_bad <= held_counts_bad;
    end
  end

  held_return_usage :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      return_before |-> return_valid == !returned_counts_bad && return_group == '0);

  // A release that starts in cycle g returns its usage in g+3 to g+6 and a return in cycle h
  // in h+1 to h+4, so no release may start from h-5 to h+1.
  held_return_in_its_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      held_ready |-> phase == RETURN_PHASE);

  held_return_misses_release_usage :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      held_ready |-> !start && started == '0);

  no_release_after_return :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) return_before |-> !start);

  held_return_not_kept_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      held_valid && ready && phase == RETURN_PHASE && started == '0 |-> held_ready);

  logic [CROSSING_W-1:0] settled_trigger;
  logic closed;
  logic due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled_trigger <= CROSSING_W'(NUM_SLOTS - 1);
    end else if (settle) begin
      settled_trigger <= trigger_ptr;
    end
  end

  assign closed = expiry_ptr != (settle ? trigger_ptr : settled_trigger);
  assign due = ready && closed && gate_for_expiry && (gate_ready || gate_hold) &&
      started[2:0] == '0 && release_waiting == '0;

  due_release_asks :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      due && !held_ready && !return_before |-> read_request);

  settle_release_never_blocked :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) due && settle |-> start);

  hold_seen :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) hold_taken);

  held_return_seen :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) held_ready);

  settle_release_after_return :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) start && settle && returned[1]);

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
    .phase(time_bus.phase),
    .settle(time_bus.settle),
    .usage_valid(usage_active),
    .usage_group(usage_group),
    .read_data(index_bus.read_data),
    .read_uncorrectable(index_bus.read_uncorrectable),
    .splice_valid(splice_valid),
    .splice_ready(splice_ready),
    .audit_clear(audit_bus.release_clear),
    .audit_slot(audit_bus.release_slot),
    .audit_lost(audit_bus.release_lost),
    .audit_list_count(audit_bus.release_list_count),
    .audit_splice_count(audit_bus.splice_count),
    .return_valid(audit_bus.return_valid),
    .return_group(audit_bus.return_group),
    .return_amount(audit_bus.return_amount),
    .read_request(index_bus.read_request),
    .release_valid(usage_bus.release_valid),
    .splice_coming(usage_bus.splice_coming),
    .splice_list(splice_list),
    .bank_quarantined(bank_quarantined),
    .gate_ready(gate_bus.release_ready),
    .gate_hold(gate_bus.release_hold),
    .gate_crossing(gate_bus.release_crossing),
    .hold_taken(gate_bus.hold_taken),
    .held_valid(gate_bus.held_valid),
    .held_ready(gate_bus.held_ready),
    .held_list(gate_bus.held_list),
    .held_list_bad(gate_bus.held_list_bad),
    .held_counts(gate_bus.held_counts),
    .held_counts_bad(gate_bus.held_counts_bad),
    .held_count(audit_bus.held_count),
    .held_return(audit_bus.held_return)
);
