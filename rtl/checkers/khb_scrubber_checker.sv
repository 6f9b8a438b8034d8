module khb_scrubber_checker
  import khb_pkg::*;
#(
    parameter int INTERVAL_W = 8,
    parameter int PASS_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic ready,
    input logic [INTERVAL_W-1:0] scrub_interval,
    input logic [CROSSING_W-1:0] write_ptr,
    input logic [CROSSING_W-1:0] expiry_ptr,
    input logic [NUM_BANKS-1:0] bank_quarantined,
    input logic [NUM_BANKS-1:0] rebuild,
    input logic [RUN_INDEX_W:0] held_count,
    input logic held_return,
    input logic [NUM_BANKS-1:0] data_request,
    input logic [NUM_BANKS-1:0] data_grant,
    input logic [NUM_BANKS-1:0][PASS_W-1:0] data_passes,
    input logic [NUM_BANKS-1:0] link_request,
    input logic [NUM_BANKS-1:0] link_grant,
    input logic [NUM_BANKS-1:0][PASS_W-1:0] link_passes,
    input logic index_request,
    input logic index_grant,
    input logic [PASS_W-1:0] index_passes,
    input logic pass_hold,
    input logic slot_valid,
    input logic [CROSSING_W-1:0] slot_index,
    input slot_t slot_data,
    input slot_select_t slot_uncorrectable,
    input logic [NUM_BANKS-1:0] slot_quarantine,
    input slot_t read_data,
    input slot_select_t read_corrected,
    input slot_select_t read_uncorrectable,
    input logic write_request,
    input logic [CROSSING_W-1:0] write_slot,
    input slot_select_t write_select,
    input slot_t write_data
);

  localparam int NUM_WALKERS = 2 * NUM_BANKS + 1;
  localparam int INDEX_WALKER = 2 * NUM_BANKS;
  localparam int BOUND_W = $clog2(BANK_DEPTH) + INTERVAL_W + 1;

  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // walkers as arrays, banks first, data then link
  logic [NUM_WALKERS-1:0] request;
  logic [NUM_WALKERS-1:0] grant;
  logic [NUM_WALKERS-1:0][PASS_W-1:0] passes;
  logic [NUM_WALKERS-1:0] held;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_walkers
    assign request[bank] = data_request[bank];
    assign grant[bank] = data_grant[bank];
    assign passes[bank] = data_passes[bank];
    assign held[bank] = 1'b0;
    assign request[NUM_BANKS+bank] = link_request[bank];
    assign grant[NUM_BANKS+bank] = link_grant[bank];
    assign passes[NUM_BANKS+bank] = link_passes[bank];
    assign held[NUM_BANKS+bank] = 1'b0;
  end

  assign request[INDEX_WALKER] = index_request;
  assign grant[INDEX_WALKER] = index_grant;
  assign passes[INDEX_WALKER] = index_passes;
  assign held[INDEX_WALKER] = pass_hold;

  // Progress bound. A walker finishes a pass within depth x max(1, interval) cycles that its
  // memory does not take from it. A cycle is taken when the walker asks and is not granted,
  // while ready is low, and for the index walker while the audit holds the pass start. The
  // largest interval seen since the previous pass counts, so a rate change cannot break it.
  for (genvar walker = 0; walker < NUM_WALKERS; walker++) begin : g_progress
    localparam int DEPTH = (walker == INDEX_WALKER) ? NUM_SLOTS : BANK_DEPTH;

    logic [INTERVAL_W-1:0] step;
    logic [INTERVAL_W-1:0] slowest;
    logic [BOUND_W-1:0] served;
    logic [BOUND_W-1:0] bound;
    logic taken;
    logic [PASS_W-1:0] last_passes;
    logic pass_done;

    assign step = (scrub_interval == '0) ? INTERVAL_W'(1) : scrub_interval;
    assign taken = !ready || held[walker] || (request[walker] && !grant[walker]);
    assign pass_done = passes[walker] != last_passes;
    assign bound = BOUND_W'(DEPTH) * BOUND_W'(slowest);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        last_passes <= '0;
      end else begin
        last_passes <= passes[walker];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        served  <= '0;
        slowest <= step;
      end else if (pass_done) begin
        served  <= BOUND_W'(!taken);
        slowest <= step;
      end else begin
        served  <= served + BOUND_W'(!taken);
        slowest <= (step > slowest) ? step : slowest;
      end
    end

    pass_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) served <= bound);

    no_request_before_ready :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        !ready |-> !request[walker]);

    grant_needs_request :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        grant[walker] |-> request[walker]);

    pass_counts_by_one :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        pass_done |-> passes[walker] == last_passes + 1'b1);
  end

  // index write-back
  function automatic logic selected_equal(input slot_t left, input slot_t right,
                                          input slot_select_t select);
    logic equal;
    equal = 1'b1;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (select.list[bank] && left.list[bank] != right.list[bank]) begin
        equal = 1'b0;
      end
    end
    if (select.column_count && left.column_count != right.column_count) begin
      equal = 1'b0;
    end
    if (select.drop_mask && left.drop_mask != right.drop_mask) begin
      equal = 1'b0;
    end
    return equal;
  endfunction

  logic [2:0] granted_history;
  logic [CROSSING_W-1:0] slot_offset;
  logic [CROSSING_W-1:0] write_offset;
  logic slot_unused;
  logic presented;
  logic presented_unused;
  logic [CROSSING_W-1:0] presented_slot;
  slot_t presented_data;
  slot_select_t presented_corrected;
  slot_select_t presented_uncorrectable;
  slot_select_t presented_repairable;
  logic zero_write;

  // slot past the write pointer at its presentation
  assign slot_offset  = crossing_offset(slot_index, expiry_ptr);
  assign write_offset = crossing_offset(write_ptr, expiry_ptr);
  assign slot_unused  = slot_offset > write_offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_history <= '0;
      presented <= 1'b0;
      presented_unused <= 1'b0;
    end else begin
      granted_history <= {granted_history[1:0], index_grant};
      presented <= slot_valid;
      presented_unused <= slot_valid && slot_unused;
    end
  end

  always_ff @(posedge clk) begin
    presented_slot <= slot_index;
    presented_data <= read_data;
    presented_corrected <= read_corrected;
    presented_uncorrectable <= read_uncorrectable;
  end

  assign presented_repairable = presented_corrected & ~presented_uncorrectable;
  assign zero_write = write_select == '1 && write_data == '0;

  write_back_three_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      write_request |-> granted_history[2] && presented);

  write_back_nothing_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      write_request |-> write_select != '0);

  write_back_to_presented_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      write_request |-> write_slot == presented_slot);

  write_back_only_corrected :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      write_request && !zero_write |-> (write_select & ~presented_corrected) == '0);

  no_write_back_uncorrectable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      write_request && !zero_write |-> (write_select & presented_uncorrectable) == '0);

  write_back_as_presented :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      write_request && !zero_write |-> selected_equal(
      write_data, presented_data, write_select
  ));

  every_correction_written_back :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slot_valid && (read_corrected & ~read_uncorrectable) != '0 |=> write_request);

  // A live slot whose six codewords were all corrected back to zero gets the same write as an
  // unused one, so only a write beyond the corrections is tied to an unused slot.
  zero_write_only_unused :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      write_request && (write_select & ~presented_repairable) != '0 |-> presented_unused);

  unused_slot_zeroed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slot_valid && slot_unused |=> write_request && zero_write);

  unused_slot_no_quarantine :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slot_valid && slot_unused |=> slot_quarantine == '0);

  unused_slot_audited_as_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slot_valid && slot_unused |-> slot_data == '0 && slot_uncorrectable == '0);

  unused_slot_repaired :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      slot_valid && slot_unused && read_uncorrectable != '0);

  // Rebuild. Each quarantine counts the crossings from the expiry pointer up to the write
  // pointer, and every move of the expiry pointer takes one off. The count runs out one cycle
  // after the noted crossing counts as released, and the crossings held in that cycle must then
  // all be returned. The rebuild must come once both hold, and not before.
  localparam int REBUILD_DELAY = 3;

  logic [RUN_INDEX_W:0] last_held_count;
  logic last_held_return;

  always_ff @(posedge clk) begin
    last_held_count  <= held_count;
    last_held_return <= held_return;
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_rebuild
    logic [CROSSING_W:0] open_left;
    logic [CROSSING_W-1:0] last_expiry;
    logic waiting;
    logic rebuilt;
    logic [1:0] overdue;
    logic counted;
    logic [RUN_INDEX_W:0] held_left;
    logic [RUN_INDEX_W:0] held_left_now;
    logic free_to_rebuild;

    // crossings held when the noted one was released and not returned before this cycle
    assign held_left_now = counted ? held_left : last_held_count - (RUN_INDEX_W + 1)'(last_held_return);
    assign free_to_rebuild = waiting && open_left == '0 && held_left_now == '0;

    always_ff @(posedge clk) begin
      if (!rst_n || !waiting || open_left != '0) begin
        counted   <= 1'b0;
        held_left <= '0;
      end else begin
        counted   <= 1'b1;
        held_left <= held_left_now - (RUN_INDEX_W + 1)'(held_return);
      end
    end

    always_ff @(posedge clk) begin
      last_expiry <= expiry_ptr;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        waiting   <= 1'b0;
        rebuilt   <= 1'b0;
        open_left <= '0;
      end else if (ready && bank_quarantined[bank] && !waiting) begin
        waiting   <= 1'b1;
        rebuilt   <= 1'b0;
        open_left <= (CROSSING_W + 1)'(crossing_offset(write_ptr, expiry_ptr)) + 1'b1;
      end else if (!bank_quarantined[bank]) begin
        waiting <= 1'b0;
      end else begin
        rebuilt <= rebuilt || rebuild[bank];
        if (expiry_ptr != last_expiry && open_left != '0) begin
          open_left <= open_left - 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !free_to_rebuild || rebuilt) begin
        overdue <= '0;
      end else if (overdue != '1) begin
        overdue <= overdue + 1'b1;
      end
    end

    rebuild_after_release :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        rebuild[bank] |-> free_to_rebuild);

    rebuild_without_delay :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        overdue < 2'(REBUILD_DELAY));

    rebuild_only_quarantined :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        rebuild[bank] |-> bank_quarantined[bank]);

    rebuild_one_cycle :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        rebuild[bank] |=> !rebuild[bank]);

    rebuild_seen :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) rebuild[bank]);

    rebuild_waits_for_held :
    cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        waiting && open_left == '0 && held_left_now != '0);
  end

endmodule

bind khb_scrubber khb_scrubber_checker #(
    .INTERVAL_W(INTERVAL_W),
    .PASS_W(PASS_W)
) u_checker (
    .*,
    .write_ptr(time_bus.write_ptr),
    .expiry_ptr(time_bus.expiry_ptr),
    .held_count(audit_bus.held_count),
    .held_return(audit_bus.held_return),
    .index_request(index_bus.read_request),
    .index_grant(index_bus.read_grant),
    .read_data(index_bus.read_data),
    .read_corrected(index_bus.read_corrected),
    .read_uncorrectable(index_bus.read_uncorrectable),
    .write_request(index_bus.write_request),
    .write_slot(index_bus.write_slot),
    .write_select(index_bus.write_select),
    .write_data(index_bus.write_data)
);
