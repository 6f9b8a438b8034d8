module khb_entry_checker
  import khb_pkg::*;
#(
    parameter  int DEPTH      = BANK_DEPTH,
    localparam int HOLD_TAG_W = RUN_INDEX_W + 1,
    localparam int HOLD_TAGS  = 1 << HOLD_TAG_W
) (
    input logic clk,
    input logic rst_n,
    input logic sweeping,
    input logic append_valid,
    input logic [1:0] prefetch_fill,
    input logic [ENTRY_W-1:0] prefetch_entry,
    input logic [CROSSING_W-1:0] append_stamp,
    input logic append_grant,
    input logic [ENTRY_W-1:0] append_entry,
    input logic [ENTRY_W-1:0] append_next,
    input logic pop_grant,
    input logic [ENTRY_W-1:0] pop_entry,
    input logic read_grant,
    input logic [ENTRY_W-1:0] read_entry,
    input logic [CROSSING_W-1:0] read_crossing,
    input logic splice_grant,
    input list_t splice_list,
    input logic quarantined,
    input logic response_link_error,
    input logic release_clear,
    input logic [CROSSING_W-1:0] release_slot,
    input logic hold_taken,
    input logic [CROSSING_W-1:0] hold_crossing,
    input logic held_valid,
    input logic held_ready,
    input list_t held_list,
    input logic held_list_bad,
    input logic walk_start,
    input logic [CROSSING_W-1:0] walk_start_crossing,
    input logic walk_start_list_bad,
    input logic walk_end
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

  // held crossings in hold order
  // A held list keeps its entries after its slot is cleared, and the same crossing number can
  // start a new list once the write pointer comes round again. Every hold therefore gets a tag
  // in hold order, and the entries of the held list carry it until the return splices them.
  logic [HOLD_TAG_W-1:0] hold_head;
  logic [HOLD_TAG_W-1:0] return_head;
  logic [CROSSING_W-1:0] held_crossing[HOLD_TAGS];
  logic held_walked[HOLD_TAGS];
  logic slot_walked[NUM_SLOTS];
  logic held_return;

  assign held_return = held_valid && held_ready;

  // oldest held list of the starting walk's crossing that no walk has started on
  logic walk_held;
  logic [HOLD_TAG_W-1:0] walk_held_tag;

  always_comb begin
    logic [HOLD_TAG_W-1:0] tag;

    walk_held = 1'b0;
    walk_held_tag = '0;
    for (int offset = 0; offset < HOLD_TAGS && walk_start; offset++) begin
      tag = return_head + HOLD_TAG_W'(offset);
      if (!walk_held && HOLD_TAG_W'(offset) < HOLD_TAG_W'(hold_head - return_head) &&
          held_crossing[tag] == walk_start_crossing && !held_walked[tag]) begin
        walk_held = 1'b1;
        walk_held_tag = tag;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_head   <= '0;
      return_head <= '0;
      for (int index = 0; index < NUM_SLOTS; index++) begin
        slot_walked[index] <= 1'b0;
      end
    end else begin
      if (release_clear) begin
        slot_walked[release_slot] <= 1'b0;
      end
      if (walk_start && !walk_held) begin
        slot_walked[walk_start_crossing] <= 1'b1;
      end
      if (walk_start && walk_held) begin
        held_walked[walk_held_tag] <= 1'b1;
      end
      if (hold_taken) begin
        hold_head <= hold_head + 1'b1;
        held_crossing[hold_head] <= hold_crossing;
        held_walked[hold_head] <= slot_walked[hold_crossing] ||
            (walk_start && !walk_held && walk_start_crossing == hold_crossing);
        slot_walked[hold_crossing] <= 1'b0;
      end
      if (held_return) begin
        return_head <= return_head + 1'b1;
      end
    end
  end

  // ghost lists
  // Every entry is free or listed. An append lists its entry and records the link that it
  // writes, and a splice walks those links from the head and frees exactly count entries.
  logic listed[DEPTH];
  logic [CROSSING_W-1:0] owner[DEPTH];
  logic on_hold[DEPTH];
  logic [HOLD_TAG_W-1:0] hold_tag[DEPTH];
  logic [ENTRY_W-1:0] ghost_next[DEPTH];
  logic append_take;
  logic splice_held;
  logic splice_bad;

  assign append_take = append_valid && prefetch_fill != '0;
  assign splice_held = listed[splice_list.head] && on_hold[splice_list.head];

  always_ff @(posedge clk) begin
    logic [ENTRY_W-1:0] entry;
    logic bad;

    if (!rst_n || sweeping) begin
      for (int index = 0; index < DEPTH; index++) begin
        listed[index] <= 1'b0;
      end
      splice_bad <= 1'b0;
    end else begin
      if (hold_taken) begin
        for (int index = 0; index < DEPTH; index++) begin
          if (listed[index] && !on_hold[index] && owner[index] == hold_crossing) begin
            on_hold[index]  <= 1'b1;
            hold_tag[index] <= hold_head;
          end
        end
      end

      bad = 1'b0;
      if (splice_grant) begin
        entry = splice_list.head;
        for (int step = 0; step < int'(splice_list.count); step++) begin
          if (!listed[entry] || owner[entry] != owner[splice_list.head] ||
              on_hold[entry] != splice_held ||
              (splice_held && hold_tag[entry] != hold_tag[splice_list.head])) begin
            bad = 1'b1;
          end
          listed[entry] <= 1'b0;
          if (step + 1 < int'(splice_list.count)) begin
            entry = ghost_next[entry];
          end
        end
        if (entry != splice_list.tail) begin
          bad = 1'b1;
        end
      end
      splice_bad <= bad;

      if (append_take) begin
        listed[prefetch_entry]  <= 1'b1;
        owner[prefetch_entry]   <= append_stamp;
        on_hold[prefetch_entry] <= 1'b0;
      end
    end
    if (append_grant) begin
      ghost_next[append_entry] <= append_next;
    end
  end

  // held return of this bank, until its splice
  logic return_open;
  logic [HOLD_TAG_W-1:0] return_tag;
  list_t return_list;

  always_ff @(posedge clk) begin
    if (!rst_n || sweeping) begin
      return_open <= 1'b0;
    end else if (held_return) begin
      return_open <= !held_list_bad && held_list.count != '0;
      return_tag  <= return_head;
      return_list <= held_list;
    end else if (splice_grant && splice_held) begin
      return_open <= 1'b0;
    end
  end

  // entry invariant
  append_takes_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || sweeping)
      append_take |-> !listed[prefetch_entry]);

  pop_takes_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || sweeping)
      pop_grant |-> !listed[pop_entry]);

  read_of_listed_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || sweeping)
      read_grant |-> listed[read_entry] && owner[read_entry] == read_crossing);

  splice_frees_its_list :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !splice_bad);

  // held lists
  held_return_of_held_crossing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      held_return |-> hold_head != return_head);

  held_list_spliced_by_its_return :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || sweeping)
      splice_grant && splice_held |->
      return_open && hold_tag[splice_list.head] == return_tag && splice_list == return_list);

  return_splices_held_list :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || sweeping)
      splice_grant && return_open && splice_list == return_list |-> splice_held);

  // walk of one crossing
  logic walk_active;
  logic walk_cut;
  logic walk_expected[DEPTH];
  logic walk_read[DEPTH];
  logic [1:0] read_in_flight;
  logic walk_missed;
  logic start_cut;
  logic walk_stopped;

  // The reader stops reading a bank for an uncorrectable slot list or link word, so such a
  // walk is not checked for missed entries. A quarantined bank drops its splices, which
  // leaves stale entries in the ghost lists.
  assign start_cut = walk_start_list_bad || quarantined || sweeping;
  assign walk_stopped = quarantined || sweeping || (read_in_flight[1] && response_link_error);

  always_ff @(posedge clk) begin
    logic missed;

    if (!rst_n) begin
      walk_active <= 1'b0;
      walk_cut <= 1'b0;
      read_in_flight <= '0;
      walk_missed <= 1'b0;
    end else begin
      read_in_flight <= {read_in_flight[0], read_grant && walk_active};

      missed = 1'b0;
      if (walk_end && walk_active && !walk_cut) begin
        for (int index = 0; index < DEPTH; index++) begin
          if (walk_expected[index] && !walk_read[index]) begin
            missed = 1'b1;
          end
        end
      end
      walk_missed <= missed;

      if (walk_active && walk_stopped) begin
        walk_cut <= 1'b1;
      end
      if (read_grant) begin
        walk_read[read_entry] <= 1'b1;
      end

      if (walk_end) begin
        walk_active <= 1'b0;
      end
      if (walk_start) begin
        walk_active <= 1'b1;
        walk_cut <= start_cut;
        for (int index = 0; index < DEPTH; index++) begin
          walk_expected[index] <= listed[index] && (walk_held ?
              on_hold[index] && hold_tag[index] == walk_held_tag :
              !on_hold[index] && owner[index] == walk_start_crossing);
          walk_read[index] <= 1'b0;
        end
      end
    end
  end

  walk_reads_entry_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || sweeping)
      read_grant |-> !walk_read[read_entry]);

  walk_reads_its_own_list :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || sweeping)
      read_grant && walk_active && !walk_start && !walk_cut |-> walk_expected[read_entry]);

  walk_reads_every_listed_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !walk_missed);

endmodule
