module khb_cluster_tx
  import khb_pkg::*;
#(
    parameter bit TRIPLICATE = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic ready,

    // words to send
    khb_stream_if.sink event_bus,
    khb_stream_if.sink service_bus,

    // output link
    output logic out_valid,
    output logic out_channel,
    output logic [WORD_W-1:0] out_data,
    input logic out_credit_event,
    input logic out_credit_service,

    // counter pulses
    output logic [1:0] credit_error,
    output logic header_sent,
    output logic payload_sent,
    output logic vote_disagree
);

  localparam int SHARE_W = $clog2(SERVICE_SHARE);
  localparam logic [SHARE_W-1:0] SHARE_LAST = SHARE_W'(SERVICE_SHARE - 1);
  localparam logic [OUTPUT_CREDIT_W-1:0] CREDIT_MAX = OUTPUT_CREDIT_W'(OUTPUT_CREDITS);

  logic [OUTPUT_CREDIT_W-1:0] event_credit;
  logic [OUTPUT_CREDIT_W-1:0] event_credit_next;
  logic [OUTPUT_CREDIT_W-1:0] service_credit;
  logic [OUTPUT_CREDIT_W-1:0] service_credit_next;
  logic [SHARE_W-1:0] event_run;
  logic [SHARE_W-1:0] event_run_next;
  logic event_credit_disagree;
  logic service_credit_disagree;
  logic event_run_disagree;

  logic event_eligible;
  logic service_eligible;
  logic both_eligible;
  logic take_event;
  logic take_service;
  logic event_return;
  logic service_return;
  logic event_credit_excess;
  logic service_credit_excess;
  word_type_e sent_type;

  // channel choice
  assign event_eligible = ready && event_bus.valid && (event_credit != '0);
  assign service_eligible = ready && service_bus.valid && (service_credit != '0);
  assign both_eligible = event_eligible && service_eligible;

  // service wins only after seven event words in a row with both channels eligible
  assign take_service = service_eligible && (!event_eligible || (event_run == SHARE_LAST));
  assign take_event = event_eligible && !take_service;

  assign event_bus.ready = take_event;
  assign service_bus.ready = take_service;

  assign event_run_next = (both_eligible && take_event) ? event_run + 1'b1 : '0;

  khb_tmr_reg #(
      .WIDTH(SHARE_W),
      .TRIPLICATE(TRIPLICATE)
  ) u_event_run (
      .clk(clk),
      .rst_n(rst_n),
      .next(event_run_next),
      .value(event_run),
      .disagree(event_run_disagree)
  );

  // credit counters
  // A return is measured against the count after this cycle's word, so a return at 8 in a cycle
  // that spends a credit of the same channel is kept.
  assign event_return = ready && out_credit_event;
  assign service_return = ready && out_credit_service;
  assign event_credit_excess = event_return && !take_event && (event_credit == CREDIT_MAX);
  assign service_credit_excess = service_return && !take_service && (service_credit == CREDIT_MAX);

  always_comb begin
    event_credit_next = event_credit;
    if (take_event && !event_return) begin
      event_credit_next = event_credit - 1'b1;
    end else if (!take_event && event_return && !event_credit_excess) begin
      event_credit_next = event_credit + 1'b1;
    end

    service_credit_next = service_credit;
    if (take_service && !service_return) begin
      service_credit_next = service_credit - 1'b1;
    end else if (!take_service && service_return && !service_credit_excess) begin
      service_credit_next = service_credit + 1'b1;
    end
  end

  khb_tmr_reg #(
      .WIDTH(OUTPUT_CREDIT_W),
      .TRIPLICATE(TRIPLICATE)
  ) u_event_credit (
      .clk(clk),
      .rst_n(rst_n),
      .next(event_credit_next),
      .value(event_credit),
      .disagree(event_credit_disagree)
  );

  khb_tmr_reg #(
      .WIDTH(OUTPUT_CREDIT_W),
      .TRIPLICATE(TRIPLICATE)
  ) u_service_credit (
      .clk(clk),
      .rst_n(rst_n),
      .next(service_credit_next),
      .value(service_credit),
      .disagree(service_credit_disagree)
  );

  assign credit_error = {service_credit_excess, event_credit_excess};

  // output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_channel <= 1'b0;
      out_data <= '0;
    end else begin
      out_valid <= take_event || take_service;
      if (take_event || take_service) begin
        out_channel <= take_service;
        out_data <= take_service ? service_bus.data : event_bus.data;
      end
    end
  end

  // words sent on the event channel
  assign sent_type = word_type_e'(out_data[WORD_W-1-:WORD_TYPE_W]);
  assign header_sent = out_valid && !out_channel && (sent_type == WORD_HEADER);
  assign payload_sent = out_valid && !out_channel && (sent_type == WORD_RECORD);

  assign vote_disagree = event_credit_disagree || service_credit_disagree || event_run_disagree;

endmodule
