module khb_cluster_plan_cover
  import khb_pkg::*;
  import khb_cluster_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ready,
    input logic in_ready,
    input logic in_valid,
    input logic out_credit_event,
    input logic out_credit_service,
    input logic psel,
    input logic penable,
    input logic pready,
    input cluster_counts_t counts,
    input logic compress_active,
    input logic mode_pending,
    input logic pipeline_idle
);

  // The simulator can see a clock edge at time zero, before the testbench drives reset, so
  // the points count once a reset has been seen.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // Internal signals are reached by upward names from the bound instance in khb_cluster_top.
  logic fill_taken;
  fill_op_e fill_op;
  logic fill_last;
  logic fill_overflow;
  logic fill_raw;
  logic handover_taken;
  logic overflow_taken;
  logic overflow_close;
  logic overflow_waits;
  word_type_e waiting_type;
  logic header_waits;
  logic event_word_waiting;
  logic service_taken;
  logic event_word_ready;

  assign fill_taken = fill_bus.valid && fill_bus.ready;
  assign fill_op = fill_bus.op;
  assign fill_last = fill_bus.last;
  assign fill_overflow = fill_bus.overflow;
  assign fill_raw = fill_bus.record.raw;
  assign handover_taken = context_bus.handover_valid && context_bus.handover_ready;
  assign overflow_taken = overflow_bus.valid && overflow_bus.ready;
  assign overflow_close = overflow_bus.close;
  assign waiting_type = word_type_e'(event_words.data[WORD_W-1-:WORD_TYPE_W]);
  assign header_waits = event_words.valid && !event_words.ready && waiting_type == WORD_HEADER &&
      !u_parser.open && u_parser.header_wait;
  assign overflow_waits = event_words.valid && !event_words.ready && waiting_type == WORD_RECORD &&
      u_parser.record_wait;
  assign event_word_waiting = event_words.valid;
  assign service_taken = service_words.valid && service_words.ready;
  assign event_word_ready = packed_words.valid;

  // history
  logic in_ready_before;
  logic ready_before;
  logic rst_n_before;
  logic busy_before;
  logic compress_before;

  always_ff @(posedge clk) begin
    in_ready_before <= in_ready;
    ready_before <= ready;
    rst_n_before <= rst_n;
    busy_before <= !pipeline_idle || event_word_waiting;
    compress_before <= compress_active;
  end

  // input link
  in_ready_rises_late :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ready && ready_before && in_ready && !in_ready_before);

  in_ready_falls_mid_event :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      in_ready_before && !in_ready && busy_before);

  word_without_credit :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) counts.overflow_error);

  // events
  empty_event :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fill_taken && fill_op == FILL_SUMMARY && fill_last);

  raw_record :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fill_taken && fill_op == FILL_RECORD && fill_raw);

  full_context :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fill_taken && fill_op == FILL_RECORD && fill_last && fill_overflow);

  event_cut :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      fill_taken && fill_op == FILL_CLOSE);

  overflow_event_closed :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      overflow_taken && overflow_close);

  overflow_waits_for_emitter :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) overflow_waits);

  header_waits_for_context :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) header_waits);

  handover_while_filling :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) handover_taken && fill_taken);

  empty_field_sent :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) counts.empty_field);

  // mode
  mode_to_bypass :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      compress_before && !compress_active);

  mode_to_compressed :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !compress_before && compress_active);

  mode_change_waits :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      mode_pending && !pipeline_idle);

  // errors
  receiver_parity_error :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      counts.parity_error[0] || counts.parity_error[1]);

  store_parity_error :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) counts.parity_error[2]);

  seed_parity_error :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) counts.parity_error[3]);

  format_error :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) |counts.format_error);

  output_credit_past_eight :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) |counts.credit_error);

  vote_disagreement :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) counts.vote_disagree);

  // link arbitration
  service_beside_event_word :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      service_taken && event_word_ready);

  // resets
  reset_mid_traffic :
  cover property (@(posedge clk) disable iff (!reset_seen) rst_n_before && !rst_n && busy_before);

  after_reset_apb :
  cover property (@(posedge clk) disable iff (!reset_seen)
      rst_n && !rst_n_before && psel && penable && pready);

  after_reset_output_credit :
  cover property (@(posedge clk) disable iff (!reset_seen)
      rst_n && !rst_n_before && (out_credit_event || out_credit_service));

  after_reset_input_word :
  cover property (@(posedge clk) disable iff (!reset_seen) rst_n && !rst_n_before && in_valid);

endmodule

bind khb_cluster_top khb_cluster_plan_cover u_plan_cover (
    .clk(clk),
    .rst_n(rst_n),
    .ready(ready),
    .in_ready(in_ready),
    .in_valid(in_valid),
    .out_credit_event(out_credit_event),
    .out_credit_service(out_credit_service),
    .psel(psel),
    .penable(penable),
    .pready(pready),
    .counts(counts),
    .compress_active(compress_active),
    .mode_pending(mode_pending),
    .pipeline_idle(pipeline_idle)
);
