module khb_audit_checker
  import khb_pkg::*;
#(
    localparam int PREFETCH_W = 2,
    localparam int POSITION_W = CROSSING_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic slot_valid,
    input logic [CROSSING_W-1:0] slot_index,
    input logic slot_counts_bad,
    input logic pass_hold,
    input logic walking,
    input logic scanning,
    input logic trusted,
    input logic [NUM_COLUMNS-1:0][USAGE_W-1:0] usage,
    input logic [USAGE_W-1:0] shared,
    input logic [NUM_BANKS-1:0][PREFETCH_W-1:0] prefetch_count,
    input logic take,
    input logic [BANK_W-1:0] take_bank,
    input logic release_clear,
    input logic [CROSSING_W-1:0] release_slot,
    input logic release_lost,
    input logic [NUM_BANKS-1:0][LIST_COUNT_W-1:0] release_list_count,
    input logic [NUM_BANKS-1:0][LIST_COUNT_W-1:0] splice_count,
    input logic [RUN_INDEX_W:0] held_count,
    input logic held_return,
    input logic return_valid,
    input logic [RELEASE_GROUP_W-1:0] return_group,
    input logic reload_valid,
    input logic [NUM_BANKS-1:0][ENTRY_W:0] free_count,
    input logic [NUM_BANKS-1:0] bank_quarantined,
    input logic [NUM_BANKS-1:0] bank_sweeping,
    input logic [NUM_BANKS-1:0] bank_mismatch
);

  localparam int COUNT_W = POSITION_W;

  // Checks wait for the first reset, because a clock edge can come before the testbench drives
  // rst_n and the state below is not defined until then.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // A check that looks back a cycle waits for a cycle with rst_n high, because the walker and
  // the counts still show the state from before the reset during a reset cycle.
  logic running;

  always_ff @(posedge clk) begin
    running <= rst_n;
  end

  // own view of the pass
  logic [POSITION_W-1:0] walked;
  logic in_order;
  logic [COUNT_W-1:0] unknown_met;
  logic [COUNT_W-1:0] lost_after_walk;
  logic pass_start;

  assign pass_start = slot_valid && slot_index == '0 && !pass_hold;

  always_ff @(posedge clk) begin
    if (!rst_n || pass_start) begin
      walked <= POSITION_W'(pass_start);
      in_order <= 1'b1;
      unknown_met <= COUNT_W'(pass_start && slot_counts_bad);
      lost_after_walk <= '0;
    end else begin
      if (slot_valid) begin
        walked <= walked + 1'b1;
        in_order <= in_order && POSITION_W'(slot_index) == walked;
        unknown_met <= unknown_met + COUNT_W'(slot_counts_bad);
      end
      if (release_clear && release_lost && POSITION_W'(release_slot) < walked) begin
        lost_after_walk <= lost_after_walk + 1'b1;
      end
    end
  end

  // Reloads are expected only after a slot's column counts were lost. Upsets in the usage
  // counters themselves are not seen here, so a case that deposits one sets this plusarg.
  logic counts_lost_seen;
  bit   usage_upsets;

  initial usage_upsets = $test$plusargs("khb_usage_upsets");

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counts_lost_seen <= 1'b0;
    end else if ((release_clear && release_lost) || (slot_valid && slot_counts_bad)) begin
      counts_lost_seen <= 1'b1;
    end
  end

  walker_holds_between_passes :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slot_valid && pass_hold |-> walking);

  // crossings held at any time since the pass started
  logic held_in_pass;
  logic return_held_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_in_pass <= 1'b0;
      return_held_before <= 1'b0;
    end else begin
      return_held_before <= held_return;
      if (pass_start) begin
        held_in_pass <= held_count != '0;
      end else if (held_count != '0) begin
        held_in_pass <= 1'b1;
      end
    end
  end

  return_starts_with_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      return_valid && return_group == '0 |-> (release_clear && !release_lost) || return_held_before);

  held_return_without_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      held_return |-> !release_clear && held_count != '0);

  no_reload_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) reload_valid |-> !held_in_pass);

  untrusted_pass_with_hold :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) scanning && held_in_pass);

  reload_from_trusted_pass :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !running)
      reload_valid |-> $past(
      scanning && trusted
  ));

  reload_after_whole_walk :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      reload_valid |-> walked == POSITION_W'(NUM_SLOTS) && in_order &&
      unknown_met == lost_after_walk);

  // a held return whose kept column counts were uncorrectable returns no group
  logic held_counts_lost_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_counts_lost_seen <= 1'b0;
    end else if (return_held_before && !return_valid) begin
      held_counts_lost_seen <= 1'b1;
    end
  end

  no_reload_without_lost_counts :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || usage_upsets)
      reload_valid |-> counts_lost_seen || held_counts_lost_seen);

  int shared_sum;

  always_comb begin
    shared_sum = 0;
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      if (int'(usage[column]) > RESERVE) begin
        shared_sum += int'(usage[column]) - RESERVE;
      end
    end
  end

  shared_exact_after_reload :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !running) $past(
      reload_valid
  ) |-> int'(shared) == shared_sum);

  // Entries of a bank counted from appends and releases alone, from the end of its last sweep.
  // A release clears its slot one cycle before its lists leave this count.
  logic [NUM_BANKS-1:0][USAGE_W-1:0] live;
  logic [NUM_BANKS-1:0] live_known;
  logic [NUM_BANKS-1:0] sweeping_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
      live_known <= '0;
      sweeping_before <= '0;
    end else begin
      sweeping_before <= bank_sweeping;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        live[bank] <= live[bank] + USAGE_W'(take && take_bank == BANK_W'(bank)) -
            (release_clear ? USAGE_W'(release_list_count[bank]) : '0);
        if (bank_quarantined[bank] || bank_sweeping[bank]) begin
          live_known[bank] <= 1'b0;
        end
        if (sweeping_before[bank] && !bank_sweeping[bank]) begin
          live[bank] <= USAGE_W'(take && take_bank == BANK_W'(bank));
          live_known[bank] <= !bank_quarantined[bank];
        end
      end
    end
  end

  // a case that deposits an upset no decoder can see sets this plusarg, and the audit must then
  // find a difference that these checks rule out
  bit undetected_upsets;

  initial undetected_upsets = $test$plusargs("khb_undetected_upsets");

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic [USAGE_W-1:0] total;

    assign total = USAGE_W'(free_count[bank]) + USAGE_W'(prefetch_count[bank]) +
        USAGE_W'(splice_count[bank]) + live[bank];

    // Held lists are in no place that this count sees until their return. A held list found
    // uncorrectable at the return quarantines its bank one cycle later, so that cycle is left out.
    entries_accounted :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || undetected_upsets)
        live_known[bank] && !bank_quarantined[bank] && !bank_sweeping[bank] && !release_clear &&
        held_count == '0 && !return_held_before |-> total == USAGE_W'(BANK_DEPTH));

    no_mismatch_after_hold :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        bank_mismatch[bank] |-> !held_in_pass);

    mismatch_in_service :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !running)
        bank_mismatch[bank] |-> !$past(
        bank_quarantined[bank]
    ) && !$past(
        bank_sweeping[bank]
    ));

    mismatch_only_when_unaccounted :
    assert property (@(posedge clk)
        disable iff (!rst_n || !reset_seen || !running || undetected_upsets)
        bank_mismatch[bank] |-> !$past(
        live_known[bank]
    ));
  end

endmodule

bind khb_scrub_audit khb_audit_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .slot_valid(slot_valid),
    .slot_index(slot_index),
    .slot_counts_bad(slot_uncorrectable.column_count),
    .pass_hold(pass_hold),
    .walking(state == AUDIT_WALK),
    .scanning(state == AUDIT_SCAN),
    .trusted(trusted),
    .usage(audit_bus.usage),
    .shared(audit_bus.shared),
    .prefetch_count(audit_bus.prefetch_count),
    .take(audit_bus.take),
    .take_bank(audit_bus.take_bank),
    .release_clear(audit_bus.release_clear),
    .release_slot(audit_bus.release_slot),
    .release_lost(audit_bus.release_lost),
    .release_list_count(audit_bus.release_list_count),
    .splice_count(audit_bus.splice_count),
    .held_count(audit_bus.held_count),
    .held_return(audit_bus.held_return),
    .return_valid(audit_bus.return_valid),
    .return_group(audit_bus.return_group),
    .reload_valid(audit_bus.reload_valid),
    .free_count(free_count),
    .bank_quarantined(bank_quarantined),
    .bank_sweeping(bank_sweeping),
    .bank_mismatch(bank_mismatch)
);
