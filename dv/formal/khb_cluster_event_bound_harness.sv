module khb_cluster_event_bound_harness
  import khb_pkg::*;
  import khb_cluster_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic handover_valid,
    input logic handover_context,
    input context_t descriptor,
    input seed_t seed,
    input store_word_t store_word,
    input logic overflow_valid,
    input logic overflow_close,
    input cluster_record_t overflow_record,
    input logic ready,
    input logic service_valid,
    input logic [WORD_W-1:0] service_data,
    input logic out_credit_event,
    input logic out_credit_service,

    // picks the hand-over that the harness follows
    input logic follow
);

  localparam int BOUND_BASE = 12;
  localparam int WAIT_W = FIELD_COUNT_W + 3;

  logic check;
  logic handover_taken;
  logic [FIELD_COUNT_W-1:0] handover_count;
  logic event_end;

  khb_cluster_proof_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .check(check)
  );

  // The framing of the field bus and the output link is proved by cluster_event_order, and is
  // assumed here together with the state facts of that proof.
  khb_cluster_chain_env #(
      .ROLE(1)
  ) u_env (
      .clk(clk),
      .rst_n(rst_n),
      .check(check),
      .handover_valid(handover_valid),
      .handover_context(handover_context),
      .descriptor(descriptor),
      .seed(seed),
      .store_word(store_word),
      .overflow_valid(overflow_valid),
      .overflow_close(overflow_close),
      .overflow_record(overflow_record),
      .ready(ready),
      .service_valid(service_valid),
      .service_data(service_data),
      .out_credit_event(out_credit_event),
      .out_credit_service(out_credit_service),
      .handover_taken(handover_taken),
      .handover_count(handover_count),
      .event_end(event_end)
  );

  // followed event, from its hand-over to its last word on out_data
  logic counted;
  logic tracking;
  logic start;
  logic [2:0] events_open;
  logic [2:0] events_ahead;
  logic [FIELD_COUNT_W-1:0] followed_count;
  logic [WAIT_W-1:0] waited;
  logic [WAIT_W-1:0] bound;
  logic finished;

  assign counted = ready && u_env.u_tx_env.u_tx.event_credit != '0;
  assign start = follow && !tracking && handover_taken && !descriptor.overflow;
  assign finished = tracking && event_end && events_ahead == '0;
  assign bound = WAIT_W'(followed_count) + WAIT_W'(followed_count / 7) + WAIT_W'(BOUND_BASE);

  // Later events queue behind the followed one and cannot delay it, so none is handed over
  // while it is followed.
  always_comb begin
    if (tracking) begin
      assume (!handover_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events_open <= '0;
      tracking <= 1'b0;
      events_ahead <= '0;
      followed_count <= '0;
      waited <= '0;
    end else begin
      events_open <= events_open + 3'(handover_taken) - 3'(event_end);
      if (start) begin
        tracking <= 1'b1;
        events_ahead <= events_open - 3'(event_end);
        followed_count <= handover_count;
        waited <= WAIT_W'(counted);
      end else if (tracking) begin
        if (finished) begin
          tracking <= 1'b0;
        end else if (event_end) begin
          events_ahead <= events_ahead - 1'b1;
        end
        waited <= waited + WAIT_W'(counted);
      end
    end
  end

  always_comb begin
    if (check && tracking) begin
      assert (waited <= bound);
    end
  end

  // Work left before the last word of the followed event leaves, for the induction: items still
  // to pass the field bus, words in the packer, one more word for the last field of each event,
  // and the bubbles of an empty packer queue or emitter queue. The service channel takes at most
  // one counted cycle in eight of them.
  localparam int WORK_W = WAIT_W + 1;

  logic [WORK_W-1:0] work;
  logic [WORK_W-1:0] cycles_left;
  logic [2:0] ends_due;

  always_comb begin
    ends_due = '0;
    for (int index = 0; index < 8; index++) begin
      if (4'(index) < u_env.u_word_ghost.due_count &&
          u_env.u_word_ghost.due[u_env.u_word_ghost.due_read+3'(index)].ends_event) begin
        ends_due = ends_due + 1'b1;
      end
    end
  end

  // ghost and unit state
  logic [WAIT_W-1:0] items_due;
  logic [WAIT_W-1:0] walk_left;
  logic [2:0] events_due;
  logic [2:0] words_queued;
  logic fields_queued;
  logic stage_valid;
  logic header_expected;

  assign items_due = u_env.u_emitter_env.u_field_ghost.expected_total;
  assign walk_left = u_env.u_emitter_env.u_field_ghost.walk_left;
  assign events_due = u_env.u_emitter_env.u_field_ghost.ahead_count;
  assign words_queued = u_env.u_packer.queue.count;
  assign fields_queued = u_env.u_emitter_env.u_emitter.queue.count != '0;
  assign stage_valid = u_env.u_emitter_env.u_emitter.stage.valid;
  assign header_expected = u_env.u_emitter_env.u_field_ghost.expected == 2'd0;

  assign work = WORK_W'(items_due) + WORK_W'(words_queued) + WORK_W'(events_due) +
      WORK_W'(words_queued == '0 && items_due != '0) +
      (!fields_queued ? (stage_valid ? WORK_W'(1) : (walk_left != '0) ? WORK_W'(2) : '0) : '0);
  assign cycles_left = work + (work + WORK_W'(u_env.u_tx_env.u_tx.event_run)) / 7;

  always_comb begin
    if (check) begin
      assert (events_open == events_due + ends_due);
      if (u_env.u_word_ghost.due_count != '0 && header_expected) begin
        assert (u_env.u_word_ghost.due[u_env.u_word_ghost.due_write-1'b1].ends_event);
      end
      if (tracking) begin
        assert (events_open != '0 && events_ahead == events_open - 1'b1);
        assert (!u_env.u_emitter_env.u_emitter.walk.overflow_open &&
                u_env.u_emitter_env.u_emitter.walk.phase != 2'd3);
        assert (WORK_W'(waited) + cycles_left <= WORK_W'(bound));
      end
    end
  end

  always_comb begin
    if (check) begin
      cover (finished);
    end
  end

endmodule
