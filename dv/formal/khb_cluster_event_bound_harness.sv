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

  khb_cluster_context_if context_bus ();
  khb_cluster_overflow_if overflow_bus ();
  khb_cluster_field_if field_bus ();
  khb_cluster_field_if bypass_bus ();
  khb_stream_if #(.WIDTH(WORD_W)) packed_words ();
  khb_stream_if #(.WIDTH(WORD_W)) service_words ();

  logic emitter_idle;
  logic cluster_field;
  logic raw_field;
  logic empty_field;
  logic parity_error;
  logic emitter_disagree;
  logic packer_empty;
  logic packer_disagree;
  logic out_valid;
  logic out_channel;
  logic [WORD_W-1:0] out_data;
  logic [1:0] credit_error;
  logic header_sent;
  logic payload_sent;
  logic tx_disagree;

  khb_cluster_context_source u_source (
      .clk(clk),
      .handover_valid(handover_valid),
      .handover_context(handover_context),
      .descriptor(descriptor),
      .seed(seed),
      .store_word(store_word),
      .context_bus(context_bus)
  );

  assign overflow_bus.valid = overflow_valid;
  assign overflow_bus.close = overflow_close;
  assign overflow_bus.record = overflow_record;

  // compressed mode only, so nothing comes from the bypass path
  assign bypass_bus.valid = 1'b0;
  assign bypass_bus.whole = 1'b1;
  assign bypass_bus.data = '0;
  assign bypass_bus.length = '0;
  assign bypass_bus.last = 1'b0;

  assign service_words.valid = service_valid;
  assign service_words.data = service_data;

  khb_cluster_emitter #(
      .TRIPLICATE(1'b1)
  ) u_emitter (
      .clk(clk),
      .rst_n(rst_n),
      .context_bus(context_bus),
      .overflow_bus(overflow_bus),
      .field_bus(field_bus),
      .idle(emitter_idle),
      .cluster_field(cluster_field),
      .raw_field(raw_field),
      .empty_field(empty_field),
      .parity_error(parity_error),
      .vote_disagree(emitter_disagree)
  );

  khb_cluster_packer #(
      .TRIPLICATE(1'b1)
  ) u_packer (
      .clk(clk),
      .rst_n(rst_n),
      .field_bus(field_bus),
      .bypass_bus(bypass_bus),
      .word_bus(packed_words),
      .empty(packer_empty),
      .vote_disagree(packer_disagree)
  );

  khb_cluster_tx #(
      .TRIPLICATE(1'b1)
  ) u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .event_bus(packed_words),
      .service_bus(service_words),
      .out_valid(out_valid),
      .out_channel(out_channel),
      .out_data(out_data),
      .out_credit_event(out_credit_event),
      .out_credit_service(out_credit_service),
      .credit_error(credit_error),
      .header_sent(header_sent),
      .payload_sent(payload_sent),
      .vote_disagree(tx_disagree)
  );

  // reset in the first cycle
  logic initialized;

  initial initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  // the finder stores only words taken as headers and summaries
  always_comb begin
    if (!initialized) begin
      assume (!rst_n);
    end
    if (handover_valid) begin
      assume (descriptor.header.word_type == WORD_HEADER);
      assume (!descriptor.summary_seen || descriptor.summary.word_type == WORD_SUMMARY);
    end
  end

  // event framing on the field bus
  localparam int FIELD_QUEUE_DEPTH = 3;

  logic [FIELD_QUEUE_DEPTH-1:0] field_whole;
  logic [FIELD_QUEUE_DEPTH-1:0] field_last;
  logic [FIELD_QUEUE_DEPTH-1:0][WORD_W-1:0] field_data;

  for (genvar index = 0; index < FIELD_QUEUE_DEPTH; index++) begin : g_fields
    assign field_whole[index] = u_emitter.storage[index].whole;
    assign field_last[index]  = u_emitter.storage[index].last;
    assign field_data[index]  = u_emitter.storage[index].data;
  end

  khb_cluster_field_ghost #(
      .ROLE(1)
  ) u_field_ghost (
      .clk(clk),
      .rst_n(rst_n),
      .check(initialized && rst_n),
      .handover_taken(context_bus.handover_valid && context_bus.handover_ready),
      .handover_count(descriptor.summary_seen ? descriptor.summary.record_count : '0),
      .field_valid(field_bus.valid),
      .field_ready(field_bus.ready),
      .field_whole(field_bus.whole),
      .field_last(field_bus.last),
      .field_data(field_bus.data),
      .phase(u_emitter.walk.phase),
      .announced_count(u_emitter.tally.announced),
      .sent_count(u_emitter.tally.sent),
      .stage_valid(u_emitter.stage.valid),
      .stage_last(u_emitter.stage.last),
      .queue_write(u_emitter.queue.write_index),
      .queue_read(u_emitter.queue.read_index),
      .queue_count(u_emitter.queue.count),
      .storage_whole(field_whole),
      .storage_last(field_last),
      .storage_data(field_data),
      .summary_word(u_emitter.summary_word)
  );

  // words on the output link
  localparam int WORD_QUEUE_DEPTH = 4;

  logic [WORD_QUEUE_DEPTH-1:0][WORD_W-1:0] word_data;
  logic event_end;

  for (genvar index = 0; index < WORD_QUEUE_DEPTH; index++) begin : g_words
    assign word_data[index] = u_packer.storage[index];
  end

  khb_cluster_word_ghost #(
      .ROLE(1)
  ) u_word_ghost (
      .clk(clk),
      .rst_n(rst_n),
      .check(initialized && rst_n),
      .item_taken(field_bus.valid && field_bus.ready),
      .item_whole(field_bus.whole),
      .item_last(field_bus.last),
      .item_length(field_bus.length),
      .item_data(field_bus.data),
      .out_valid(out_valid),
      .out_channel(out_channel),
      .out_data(out_data),
      .packer_open(u_packer.control.open),
      .packer_fill(u_packer.control.fill),
      .queue_write(u_packer.queue.write_index),
      .queue_read(u_packer.queue.read_index),
      .queue_count(u_packer.queue.count),
      .storage_data(word_data),
      .event_end(event_end)
  );

  // The framing of the field bus and the output link is proved by cluster_event_order, and is
  // assumed here together with the state facts of that proof.
  always_comb begin
    if (initialized && rst_n) begin
      assume (u_word_ghost.open == (u_field_ghost.expected == 2'd2 &&
                                    u_field_ghost.fields_left !=
                                    u_field_ghost.announced[u_field_ghost.ahead_read]));
    end
  end

  // followed event, from its hand-over to its last word on out_data
  logic handover_taken;
  logic counted;
  logic tracking;
  logic start;
  logic [2:0] events_open;
  logic [2:0] events_ahead;
  logic [FIELD_COUNT_W-1:0] followed_count;
  logic [WAIT_W-1:0] waited;
  logic [WAIT_W-1:0] bound;
  logic finished;

  assign handover_taken = context_bus.handover_valid && context_bus.handover_ready;
  assign counted = ready && u_tx.event_credit != '0;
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
        followed_count <= descriptor.summary_seen ? descriptor.summary.record_count : '0;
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
    if (initialized && rst_n && tracking) begin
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
      if (4'(index) < u_word_ghost.due_count &&
          u_word_ghost.due[u_word_ghost.due_read+3'(index)].ends_event) begin
        ends_due = ends_due + 1'b1;
      end
    end
  end

  assign work = WORK_W'(u_field_ghost.expected_total) + WORK_W'(u_packer.queue.count) +
      WORK_W'(u_field_ghost.ahead_count) +
      WORK_W'(u_packer.queue.count == '0 && u_field_ghost.expected_total != '0) +
      ((u_emitter.queue.count == '0) ? (u_emitter.stage.valid ? WORK_W'(1) :
      (u_field_ghost.walk_left != '0) ? WORK_W'(2) : '0) : '0);
  assign cycles_left = work + (work + WORK_W'(u_tx.event_run)) / 7;

  always_comb begin
    if (initialized && rst_n) begin
      assert (events_open == 3'(u_field_ghost.ahead_count) + ends_due);
      if (u_word_ghost.due_count != '0 && u_field_ghost.expected == 2'd0) begin
        assert (u_word_ghost.due[u_word_ghost.due_write-1'b1].ends_event);
      end
      if (tracking) begin
        assert (events_open != '0 && events_ahead == events_open - 1'b1);
        assert (!u_emitter.walk.overflow_open && u_emitter.walk.phase != 2'd3);
        assert (WORK_W'(waited) + cycles_left <= WORK_W'(bound));
      end
    end
  end

  always_comb begin
    if (initialized && rst_n) begin
      cover (finished);
    end
  end

endmodule
