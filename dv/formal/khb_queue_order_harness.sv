module khb_queue_order_harness
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic [TAG_W-1:0] push_tag,
    input logic [CROSSING_W-1:0] push_crossing,
    input logic [WINDOW_W-1:0] push_window_less_one,
    input logic [RUN_INDEX_W-1:0] push_first_run,
    input logic pop,

    // picks the push that the harness follows
    input logic track_start
);

  localparam int COUNT_W = TRIGGER_INDEX_W + 1;

  logic head_valid;
  logic [TAG_W-1:0] head_tag;
  logic [CROSSING_W-1:0] head_crossing;
  logic [WINDOW_W-1:0] head_window_less_one;
  logic [RUN_INDEX_W-1:0] head_first_run;
  logic head_uncorrectable;
  logic [COUNT_W-1:0] count;
  logic [QUEUE_COUNT_W-1:0] corrected;

  khb_trigger_queue #(
      .TRIPLICATE(1'b1)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_tag(push_tag),
      .push_crossing(push_crossing),
      .push_window_less_one(push_window_less_one),
      .push_first_run(push_first_run),
      .pop(pop),
      .head_valid(head_valid),
      .head_tag(head_tag),
      .head_crossing(head_crossing),
      .head_window_less_one(head_window_less_one),
      .head_first_run(head_first_run),
      .head_uncorrectable(head_uncorrectable),
      .count(count),
      .corrected(corrected)
  );

  // reset in the first cycle
  logic initialized;

  initial initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  // matcher side of the queue
  // The matcher accepts a trigger only while the queue has room, and the event builder pops
  // only a valid head.
  always_comb begin
    if (!initialized) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume (!push || count < COUNT_W'(TRIGGER_DEPTH));
      assume (!pop || head_valid);
    end
  end

  // followed trigger
  logic pop_taken;
  logic tracking;
  logic tracked_done;
  logic [COUNT_W-1:0] ahead;
  logic [TAG_W-1:0] tracked_tag;
  logic [CROSSING_W-1:0] tracked_crossing;
  logic [WINDOW_W-1:0] tracked_window_less_one;
  logic [RUN_INDEX_W-1:0] tracked_first_run;
  logic tracked_leaves;

  assign pop_taken = pop && count != '0;
  assign tracked_leaves = tracking && pop_taken && ahead == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      tracked_done <= 1'b0;
      ahead <= '0;
    end else if (!tracking && !tracked_done && push && track_start) begin
      tracking <= 1'b1;
      ahead <= pop_taken ? count - 1'b1 : count;
      tracked_tag <= push_tag;
      tracked_crossing <= push_crossing;
      tracked_window_less_one <= push_window_less_one;
      tracked_first_run <= push_first_run;
    end else if (tracked_leaves) begin
      tracking <= 1'b0;
      tracked_done <= 1'b1;
    end else if (tracking && pop_taken) begin
      ahead <= ahead - 1'b1;
    end
  end

  // the followed trigger leaves in its turn with its own fields
  logic head_matches;

  assign head_matches = head_tag == tracked_tag && head_crossing == tracked_crossing &&
      head_window_less_one == tracked_window_less_one && head_first_run == tracked_first_run &&
      !head_uncorrectable;

  always_comb begin
    if (initialized && rst_n) begin
      assert (!tracked_leaves || head_matches);
      assert (!tracking || ahead < count);
    end
  end

  // queue state that makes the order inductive
  logic [TRIGGER_INDEX_W-1:0] tracked_index;
  logic tracked_stored;
  logic head_stored;
  logic pointers_consistent;

  assign tracked_index = u_queue.head_index + ahead[TRIGGER_INDEX_W-1:0];
  assign tracked_stored = u_queue.entry_value[tracked_index].tag == tracked_tag &&
      u_queue.entry_value[tracked_index].crossing == tracked_crossing &&
      u_queue.binding_value[tracked_index].window_less_one == tracked_window_less_one &&
      u_queue.binding_value[tracked_index].first_run == tracked_first_run &&
      !u_queue.entry_uncorrectable[tracked_index];
  assign head_stored = u_queue.head_entry == u_queue.entry_value[u_queue.head_index] &&
      u_queue.head_binding == u_queue.binding_value[u_queue.head_index] &&
      head_uncorrectable == u_queue.entry_uncorrectable[u_queue.head_index];
  assign pointers_consistent = count <= COUNT_W'(TRIGGER_DEPTH) &&
      u_queue.tail_index - u_queue.head_index == count[TRIGGER_INDEX_W-1:0] &&
      (!head_valid || count != '0);

  always_comb begin
    if (initialized && rst_n) begin
      assert (!tracking || tracked_stored);
      assert (!head_valid || head_stored);
      assert (pointers_consistent);
    end
  end

  always_comb begin
    if (initialized) begin
      cover (tracked_done && count == COUNT_W'(TRIGGER_DEPTH));
    end
  end

endmodule
