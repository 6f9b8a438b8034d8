module khb_entry_ghost_checker
  import khb_pkg::*;
#(
    parameter  int DEPTH      = BANK_DEPTH,
    localparam int RANK_W     = ENTRY_W + 1,
    localparam int HOLD_TAG_W = RUN_INDEX_W + 1,
    localparam int HOLD_TAGS  = 1 << HOLD_TAG_W
) (
    input logic clk,
    input logic rst_n,
    input logic sweeping,
    input logic quarantined,
    input logic [RANK_W-1:0] free_count,
    input logic [ENTRY_W-1:0] free_tail,
    input logic [1:0] prefetch_fill,
    input logic [ENTRY_W-1:0] prefetch_entry,
    input logic append_valid,
    input logic [CROSSING_W-1:0] append_stamp,
    input logic [ENTRY_W-1:0] append_next,
    input logic append_grant,
    input logic [ENTRY_W-1:0] append_entry,
    input logic [ENTRY_W-1:0] append_written_next,
    input logic pop_grant,
    input logic [ENTRY_W-1:0] pop_entry,
    input logic read_grant,
    input logic [ENTRY_W-1:0] read_entry,
    input logic response_valid,
    input logic [ENTRY_W-1:0] response_next,
    input logic response_link_error,
    input logic splice_grant,
    input logic splice_link_write,
    input list_t splice_list,
    input logic writeback_grant,
    input logic [ENTRY_W-1:0] writeback_entry,
    input logic [ENTRY_W-1:0] writeback_next,
    input logic hold_taken,
    input logic [CROSSING_W-1:0] hold_crossing
);

  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] HELD = 2'd1;
  localparam logic [1:0] QUEUED = 2'd2;
  localparam logic [1:0] LISTED = 2'd3;

  // The simulator can see a clock edge at time zero, before the testbench drives reset, so
  // the checks start once a reset has been seen.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // A quarantined bank drops splices and pops, so the ghost is stale until the rebuild sweep
  // starts it again. Upsets that no decoder sees break the lists, so they turn the checks off.
  logic stale;
  logic checking;
  logic undetected_upsets;

  initial undetected_upsets = $test$plusargs("khb_undetected_upsets");

  always_ff @(posedge clk) begin
    if (!rst_n || sweeping) begin
      stale <= 1'b0;
    end else if (quarantined) begin
      stale <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen && !sweeping && !quarantined && !stale && !undetected_upsets;

  // ghost owner of every entry
  logic [1:0] owner[DEPTH];
  logic [CROSSING_W-1:0] owner_list[DEPTH];
  logic [RANK_W-1:0] rank[DEPTH];
  logic [ENTRY_W-1:0] ghost_next[DEPTH];
  logic [RANK_W-1:0] free_base;
  logic [RANK_W-1:0] ghost_free;
  logic [RANK_W-1:0] list_count[NUM_SLOTS];
  logic [2:0] list_queued[NUM_SLOTS];

  // A held list leaves its slot while its entries stay listed, and the slot starts a new list.
  // Held lists are told apart by a tag in hold order and keep their own count.
  logic on_hold[DEPTH];
  logic [HOLD_TAG_W-1:0] hold_tag[DEPTH];
  logic [HOLD_TAG_W-1:0] hold_head;
  logic [RANK_W-1:0] held_count[HOLD_TAGS];
  logic splice_held;

  assign splice_held = owner[splice_list.head] == LISTED && on_hold[splice_list.head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_head <= '0;
    end else if (hold_taken) begin
      hold_head <= hold_head + 1'b1;
      held_count[hold_head] <= list_count[hold_crossing];
    end
  end

  always_ff @(posedge clk) begin
    logic [ENTRY_W-1:0] entry;
    logic [CROSSING_W-1:0] list;

    if (!rst_n || sweeping) begin
      for (int index = 0; index < DEPTH; index++) begin
        owner[index] <= FREE;
        rank[index] <= RANK_W'(index);
        ghost_next[index] <= ENTRY_W'(index + 1);
      end
      for (int index = 0; index < NUM_SLOTS; index++) begin
        list_count[index]  <= '0;
        list_queued[index] <= '0;
      end
      free_base  <= '0;
      ghost_free <= RANK_W'(DEPTH);
    end else begin
      if (pop_grant) begin
        owner[pop_entry] <= HELD;
        free_base <= free_base + 1'b1;
        ghost_free <= ghost_free - 1'b1;
      end

      // a splice frees its list in link order behind the free tail
      if (splice_grant) begin
        entry = splice_list.head;
        list  = owner_list[entry];
        ghost_next[free_tail] <= splice_list.head;
        for (int step = 0; step < int'(splice_list.count) && step < DEPTH; step++) begin
          owner[entry] <= FREE;
          rank[entry]  <= free_base + ghost_free + RANK_W'(step);
          entry = ghost_next[entry];
        end
        if (!splice_held) begin
          list_count[list] <= '0;
        end
        ghost_free <= ghost_free + RANK_W'(splice_list.count);
      end

      if (hold_taken) begin
        for (int index = 0; index < DEPTH; index++) begin
          if (owner[index] == LISTED && !on_hold[index] && owner_list[index] == hold_crossing) begin
            on_hold[index]  <= 1'b1;
            hold_tag[index] <= hold_head;
          end
        end
        list_count[hold_crossing] <= '0;
      end

      if (append_valid) begin
        on_hold[prefetch_entry] <= 1'b0;
        owner[prefetch_entry] <= QUEUED;
        owner_list[prefetch_entry] <= append_stamp;
        rank[prefetch_entry] <= list_count[append_stamp];
        list_count[append_stamp] <= list_count[append_stamp] + 1'b1;
      end
      if (append_grant) begin
        owner[append_entry] <= LISTED;
        ghost_next[append_entry] <= append_written_next;
      end
      for (int index = 0; index < NUM_SLOTS; index++) begin
        list_queued[index] <= list_queued[index] +
            3'(append_valid && append_stamp == CROSSING_W'(index)) -
            3'(append_grant && owner_list[append_entry] == CROSSING_W'(index));
      end
    end
  end

  // histories
  logic [2:0] append_history_valid;
  logic [2:0][ENTRY_W-1:0] append_history_entry;
  logic [1:0][CROSSING_W-1:0] append_history_stamp;
  logic [CROSSING_W-1:0] splice_stamp;
  logic [1:0] read_history_check;
  logic [1:0][ENTRY_W-1:0] read_history_next;
  logic read_check;

  assign read_check = read_grant && owner[read_entry] == LISTED && rank[read_entry] != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || sweeping) begin
      append_history_valid <= '0;
      read_history_check   <= '0;
    end else begin
      append_history_valid <= {append_history_valid[1:0], append_valid};
      read_history_check   <= {read_history_check[0], read_check};
    end
    append_history_entry <= {append_history_entry[1:0], prefetch_entry};
    append_history_stamp <= {append_history_stamp[0], append_stamp};
    read_history_next <= {read_history_next[0], ghost_next[read_entry]};
  end

  // bank side
  ghost_pop_at_free_head :
  assert property (@(posedge clk) disable iff (!checking)
      pop_grant |-> owner[pop_entry] == FREE && rank[pop_entry] == free_base);

  ghost_append_of_prefetched :
  assert property (@(posedge clk) disable iff (!checking)
      append_valid |-> prefetch_fill != '0 && owner[prefetch_entry] == HELD);

  ghost_append_write_of_queued :
  assert property (@(posedge clk) disable iff (!checking)
      append_grant |-> owner[append_entry] == QUEUED);

  ghost_append_written_in_time :
  assert property (@(posedge clk) disable iff (!checking)
      append_history_valid[2] |-> owner[append_history_entry[2]] != QUEUED);

  ghost_listed_link_in_list :
  assert property (@(posedge clk) disable iff (!checking)
      append_grant && rank[append_entry] != '0 |->
      owner[append_written_next] == LISTED && !on_hold[append_written_next] &&
      owner_list[append_written_next] == owner_list[append_entry] &&
      rank[append_written_next] + 1'b1 == rank[append_entry]);

  ghost_free_link_to_tail :
  assert property (@(posedge clk) disable iff (!checking)
      splice_link_write |-> owner[free_tail] == FREE &&
      rank[free_tail] == free_base + ghost_free - 1'b1);

  ghost_free_count :
  assert property (@(posedge clk) disable iff (!checking) free_count == ghost_free);

  ghost_response_names_successor :
  assert property (@(posedge clk) disable iff (!checking)
      response_valid && read_history_check[1] && !response_link_error |->
      response_next == read_history_next[1]);

  ghost_writeback_keeps_link :
  assert property (@(posedge clk) disable iff (!checking)
      writeback_grant && (owner[writeback_entry] == LISTED || owner[writeback_entry] == FREE) &&
      !(owner[writeback_entry] == LISTED && rank[writeback_entry] == '0) &&
      !(owner[writeback_entry] == FREE && rank[writeback_entry] == free_base + ghost_free - 1'b1)
      |-> writeback_next == ghost_next[writeback_entry]);

  // index, release and reader side
  ghost_append_at_list_head :
  assert property (@(posedge clk) disable iff (!checking)
      append_valid && list_count[append_stamp] != '0 |->
      owner[append_next][1] && !(owner[append_next] == LISTED && on_hold[append_next]) &&
      owner_list[append_next] == append_stamp &&
      rank[append_next] + 1'b1 == list_count[append_stamp]);

  ghost_splice_of_whole_list :
  assert property (@(posedge clk) disable iff (!checking)
      splice_grant && !splice_held |->
      owner[splice_list.head] == LISTED && owner[splice_list.tail] == LISTED &&
      !on_hold[splice_list.tail] &&
      owner_list[splice_list.tail] == owner_list[splice_list.head] &&
      rank[splice_list.tail] == '0 &&
      RANK_W'(splice_list.count) == list_count[owner_list[splice_list.head]] &&
      rank[splice_list.head] + 1'b1 == list_count[owner_list[splice_list.head]] &&
      list_queued[owner_list[splice_list.head]] == '0);

  ghost_splice_of_whole_held_list :
  assert property (@(posedge clk) disable iff (!checking)
      splice_grant && splice_held |->
      owner[splice_list.tail] == LISTED && on_hold[splice_list.tail] &&
      hold_tag[splice_list.tail] == hold_tag[splice_list.head] &&
      rank[splice_list.tail] == '0 &&
      RANK_W'(splice_list.count) == held_count[hold_tag[splice_list.head]] &&
      rank[splice_list.head] + 1'b1 == held_count[hold_tag[splice_list.head]]);

  assign splice_stamp = owner_list[splice_list.head];

  // appends of a new list of the same crossing can meet the splice of a held list
  ghost_splice_after_appends :
  assert property (@(posedge clk) disable iff (!checking)
      splice_grant && !splice_held |->
      !(append_valid && append_stamp == splice_stamp) &&
      !(append_history_valid[0] && append_history_stamp[0] == splice_stamp) &&
      !(append_history_valid[1] && append_history_stamp[1] == splice_stamp));

  ghost_read_of_listed :
  assert property (@(posedge clk) disable iff (!checking)
      read_grant |-> owner[read_entry] == LISTED);

endmodule
