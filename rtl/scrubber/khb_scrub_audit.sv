module khb_scrub_audit
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic slot_valid,
    input logic [CROSSING_W-1:0] slot_index,
    input slot_t slot_data,
    input slot_select_t slot_uncorrectable,
    output logic pass_hold,
    khb_audit_if.scrubber audit_bus,
    input logic [NUM_BANKS-1:0][ENTRY_W:0] free_count,
    input logic [NUM_BANKS-1:0] bank_quarantined,
    input logic [NUM_BANKS-1:0] bank_sweeping,
    output logic [NUM_BANKS-1:0] bank_mismatch
);

  localparam int POSITION_W = CROSSING_W + 1;
  localparam int SUM_W = USAGE_W + 1;
  localparam int UNKNOWN_SLOTS = 4;
  localparam int SETTLE_CYCLES = 3;
  localparam int SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam logic [POSITION_W-1:0] WALK_END = POSITION_W'(NUM_SLOTS);

  typedef enum logic [2:0] {
    AUDIT_IDLE,
    AUDIT_WALK,
    AUDIT_SETTLE,
    AUDIT_CHECK,
    AUDIT_SCAN
  } audit_state_e;

  typedef struct packed {
    logic valid;
    logic resolved;
    logic [CROSSING_W-1:0] slot;
  } unknown_t;

  audit_state_e state;
  logic [POSITION_W-1:0] position;
  logic [SETTLE_W-1:0] settle_count;
  logic [COLUMN_W-1:0] scan_column;
  logic pass_start;
  logic pass_active;
  logic broken;
  logic broken_now;
  logic trusted;

  // walk order
  assign pass_start  = state == AUDIT_IDLE && slot_valid && slot_index == '0;
  assign pass_active = state != AUDIT_IDLE;
  assign pass_hold   = pass_active;

  // Events are counted against the slot as the walker saw it. A slot presented before the
  // event's own index cycle missed the write, so the event is added to the sums.
  function automatic logic passed(input logic [POSITION_W-1:0] walked,
                                  input logic [CROSSING_W-1:0] slot);
    return POSITION_W'(slot) < walked;
  endfunction

  logic take_passed;
  logic release_passed;

  assign take_passed = audit_bus.take && passed(position, audit_bus.take_slot);
  assign release_passed = audit_bus.release_clear && passed(position, audit_bus.release_slot);

  // walked slot, registered
  logic walk_valid;
  column_counts_t walk_counts;
  logic walk_counts_bad;
  logic [NUM_BANKS-1:0][LIST_COUNT_W-1:0] walk_lists;
  logic [NUM_BANKS-1:0] walk_lists_bad;
  logic [CROSSING_W-1:0] walk_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_valid <= 1'b0;
    end else begin
      walk_valid <= slot_valid && (pass_start || state == AUDIT_WALK);
    end
  end

  always_ff @(posedge clk) begin
    walk_counts <= slot_data.column_count;
    walk_counts_bad <= slot_uncorrectable.column_count;
    walk_slot <= slot_index;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      walk_lists[bank] <= slot_data.list[bank].count;
      walk_lists_bad[bank] <= slot_uncorrectable.list[bank];
    end
  end

  // returned usage counts for a slot the walker had passed
  logic return_counted;
  logic return_use;

  // A held return comes without a slot clear, and its crossing has already left the index.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_counted <= 1'b0;
    end else if (audit_bus.release_clear) begin
      return_counted <= release_passed && !audit_bus.release_lost;
    end else if (audit_bus.held_return) begin
      return_counted <= 1'b0;
    end
  end

  assign return_use = audit_bus.return_valid &&
      (audit_bus.return_group == '0 ? release_passed && !audit_bus.release_lost : return_counted);

  // usage sums
  logic [NUM_COLUMNS-1:0][USAGE_W-1:0] usage_sum;
  logic [NUM_COLUMNS-1:0][USAGE_W-1:0] usage_sum_next;
  logic [NUM_COLUMNS-1:0] usage_sum_bad;

  always_comb begin
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      logic [SUM_W-1:0] grown;
      logic [SLOT_COUNT_W-1:0] returned;
      grown = SUM_W'(usage_sum[column]);
      if (walk_valid && !walk_counts_bad) begin
        grown = grown + SUM_W'(walk_counts[column]);
      end
      if (take_passed && audit_bus.take_column == COLUMN_W'(column)) begin
        grown = grown + 1'b1;
      end
      returned = '0;
      if (return_use && int'(audit_bus.return_group) == column / RELEASE_GROUP) begin
        returned = audit_bus.return_amount[column%RELEASE_GROUP];
      end
      usage_sum_bad[column] = grown < SUM_W'(returned) ||
          grown - SUM_W'(returned) > SUM_W'(TOTAL_ENTRIES);
      usage_sum_next[column] = USAGE_W'(grown - SUM_W'(returned));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || pass_start) begin
      usage_sum <= '0;
    end else begin
      usage_sum <= usage_sum_next;
    end
  end

  // list sums, per bank
  logic [NUM_BANKS-1:0][USAGE_W-1:0] list_sum;

  always_ff @(posedge clk) begin
    if (!rst_n || pass_start) begin
      list_sum <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        list_sum[bank] <= list_sum[bank]
            + ((walk_valid && !walk_lists_bad[bank]) ? USAGE_W'(walk_lists[bank]) : '0)
            + USAGE_W'(take_passed && audit_bus.take_bank == BANK_W'(bank))
            - (release_passed ? USAGE_W'(audit_bus.release_list_count[bank]) : '0);
      end
    end
  end

  // slots whose column counts the walker could not read
  unknown_t [UNKNOWN_SLOTS-1:0] unknown;
  logic [UNKNOWN_SLOTS-1:0] unknown_hit;
  logic [UNKNOWN_SLOTS-1:0] unknown_open;
  logic [UNKNOWN_SLOTS-1:0] unknown_pick;
  logic unknown_add;
  logic unknown_full;

  always_comb begin
    unknown_pick = '0;
    for (int entry = UNKNOWN_SLOTS - 1; entry >= 0; entry--) begin
      unknown_hit[entry] = unknown[entry].valid && !unknown[entry].resolved &&
          unknown[entry].slot == audit_bus.release_slot;
      unknown_open[entry] = unknown[entry].valid && !unknown[entry].resolved;
      if (!unknown[entry].valid) begin
        unknown_pick = UNKNOWN_SLOTS'(1) << entry;
      end
    end
  end

  assign unknown_add  = walk_valid && walk_counts_bad;
  assign unknown_full = unknown_pick == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || pass_start) begin
      unknown <= '0;
    end else begin
      for (int entry = 0; entry < UNKNOWN_SLOTS; entry++) begin
        if (release_passed && audit_bus.release_lost && unknown_hit[entry]) begin
          unknown[entry].resolved <= 1'b1;
        end
        if (unknown_add && unknown_pick[entry]) begin
          unknown[entry] <= '{valid: 1'b1, resolved: 1'b0, slot: walk_slot};
        end
      end
    end
  end

  // A lost return of a slot that was read whole leaves its counts in the sums, and a full
  // return of a slot that was unreadable takes counts that were never added.
  assign broken_now = (slot_valid && pass_active && (state != AUDIT_WALK ||
      POSITION_W'(slot_index) != position)) ||
      (unknown_add && unknown_full) ||
      (release_passed && audit_bus.release_lost && unknown_hit == '0) ||
      (release_passed && !audit_bus.release_lost && unknown_hit != '0) ||
      (pass_active && usage_sum_bad != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || pass_start) begin
      broken <= 1'b0;
    end else if (broken_now) begin
      broken <= 1'b1;
    end
  end

  // A held crossing keeps entries and usage that no slot shows, so the pass proves nothing.
  logic held_now;
  logic held_seen;

  assign held_now = audit_bus.held_count != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_seen <= 1'b0;
    end else if (pass_start) begin
      held_seen <= held_now;
    end else if (held_now) begin
      held_seen <= 1'b1;
    end
  end

  assign trusted = !broken && !broken_now && unknown_open == '0 && !held_seen && !held_now;

  // pass sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= AUDIT_IDLE;
      position <= '0;
      settle_count <= '0;
      scan_column <= '0;
    end else begin
      case (state)
        AUDIT_IDLE: begin
          if (pass_start) begin
            state <= AUDIT_WALK;
            position <= POSITION_W'(1);
          end
        end
        AUDIT_WALK: begin
          if (slot_valid) begin
            position <= position + 1'b1;
            if (position == WALK_END - 1'b1) begin
              state <= AUDIT_SETTLE;
              settle_count <= SETTLE_W'(SETTLE_CYCLES);
            end
          end
        end
        AUDIT_SETTLE: begin
          settle_count <= settle_count - 1'b1;
          if (settle_count == SETTLE_W'(1)) begin
            state <= AUDIT_CHECK;
          end
        end
        AUDIT_CHECK: begin
          scan_column <= '0;
          if (!audit_bus.release_clear) begin
            state <= AUDIT_SCAN;
          end
        end
        AUDIT_SCAN: begin
          scan_column <= scan_column + 1'b1;
          if (scan_column == COLUMN_W'(NUM_COLUMNS - 1)) begin
            state <= AUDIT_IDLE;
            position <= '0;
          end
        end
        default: state <= AUDIT_IDLE;
      endcase
    end
  end

  // Usage as admission holds it now still lacks the admission written in this cycle, which
  // the sums only take at the clock edge.
  logic [USAGE_W-1:0] scan_expected;
  logic scan_differs;

  assign scan_expected = usage_sum[scan_column] +
      USAGE_W'(audit_bus.take && audit_bus.take_column == scan_column);
  assign scan_differs = scan_expected != audit_bus.usage[scan_column];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      audit_bus.reload_valid <= 1'b0;
    end else begin
      audit_bus.reload_valid <= state == AUDIT_SCAN && trusted && scan_differs;
    end
  end

  always_ff @(posedge clk) begin
    audit_bus.reload_column <= scan_column;
    audit_bus.reload_value  <= usage_sum_next[scan_column];
  end

  // banks that left service or showed an unreadable list during the pass
  logic [NUM_BANKS-1:0] bank_skipped;
  logic [NUM_BANKS-1:0] bank_skipped_now;

  assign bank_skipped_now = bank_skipped | bank_quarantined | bank_sweeping |
      (walk_valid ? walk_lists_bad : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_skipped <= '0;
    end else if (pass_start) begin
      bank_skipped <= bank_quarantined | bank_sweeping;
    end else if (pass_active) begin
      bank_skipped <= bank_skipped_now;
    end
  end

  // Each entry is free, prefetched, waiting for its splice or in one list of the index. A
  // release clears its slot one cycle before its lists leave the sums, so the check avoids that
  // cycle.
  logic [NUM_BANKS-1:0][USAGE_W-1:0] bank_total;
  logic bank_check;

  assign bank_check = state == AUDIT_CHECK && !audit_bus.release_clear && !held_seen && !held_now;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_total[bank] = USAGE_W'(free_count[bank]) + USAGE_W'(audit_bus.prefetch_count[bank]) +
          USAGE_W'(audit_bus.splice_count[bank]) + list_sum[bank];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_mismatch <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bank_mismatch[bank] <= bank_check && !bank_skipped_now[bank] &&
            bank_total[bank] != USAGE_W'(BANK_DEPTH);
      end
    end
  end

  logic unused_inputs;

  assign unused_inputs = ^{audit_bus.shared, slot_data.drop_mask, slot_uncorrectable.drop_mask};

endmodule
