module khb_entry_checker
  import khb_pkg::*;
#(
    parameter int DEPTH = BANK_DEPTH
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
    input logic [CROSSING_W-1:0] write_ptr,
    input logic walk_start,
    input logic [CROSSING_W-1:0] walk_start_crossing,
    input logic walk_start_lost,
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

  // ghost lists
  // Every entry is free or listed. An append lists its entry and records the link that it
  // writes, and a splice walks those links from the head and frees exactly count entries.
  logic listed[DEPTH];
  logic [CROSSING_W-1:0] owner[DEPTH];
  logic [ENTRY_W-1:0] ghost_next[DEPTH];
  logic append_take;
  logic splice_bad;

  assign append_take = append_valid && prefetch_fill != '0;

  always_ff @(posedge clk) begin
    logic [ENTRY_W-1:0] entry;
    logic bad;

    if (!rst_n || sweeping) begin
      for (int index = 0; index < DEPTH; index++) begin
        listed[index] <= 1'b0;
      end
      splice_bad <= 1'b0;
    end else begin
      bad = 1'b0;
      if (splice_grant) begin
        entry = splice_list.head;
        for (int step = 0; step < int'(splice_list.count); step++) begin
          if (!listed[entry]) begin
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
        listed[prefetch_entry] <= 1'b1;
        owner[prefetch_entry]  <= append_stamp;
      end
    end
    if (append_grant) begin
      ghost_next[append_entry] <= append_next;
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

  // walk of one crossing
  logic walk_active;
  logic [CROSSING_W-1:0] walk_crossing;
  logic walk_cut;
  logic walk_expected[DEPTH];
  logic walk_read[DEPTH];
  logic [1:0] read_in_flight;
  logic walk_missed;
  logic start_late;
  logic walk_late;
  logic start_cut;
  logic walk_stopped;

  function automatic logic past_deadline(input logic [CROSSING_W-1:0] candidate);
    return write_ptr - candidate >= CROSSING_W'(SLOT_DEADLINE);
  endfunction

  // The reader stops reading a bank for a lost crossing, an uncorrectable slot list or link
  // word, and at the slot deadline, so such a walk is not checked for missed entries. A
  // quarantined bank drops its splices, which leaves stale entries in the ghost lists.
  assign start_late = past_deadline(walk_start_crossing);
  assign walk_late = past_deadline(walk_crossing);
  assign start_cut = walk_start_lost || walk_start_list_bad || start_late || quarantined ||
      sweeping;
  assign walk_stopped = walk_late || quarantined || sweeping ||
      (read_in_flight[1] && response_link_error);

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
        walk_crossing <= walk_start_crossing;
        walk_cut <= start_cut;
        for (int index = 0; index < DEPTH; index++) begin
          walk_expected[index] <= listed[index] && owner[index] == walk_start_crossing;
          walk_read[index] <= 1'b0;
        end
      end
    end
  end

  walk_reads_entry_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || sweeping)
      read_grant |-> !walk_read[read_entry]);

  walk_reads_every_listed_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !walk_missed);

endmodule
