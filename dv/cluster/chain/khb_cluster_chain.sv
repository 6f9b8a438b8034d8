module khb_cluster_chain
  import khb_pkg::*;
#(
    parameter bit TRIPLICATE = 1'b1,
    parameter bit SCRUBBER   = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // hit buffer
    output logic ready,
    output logic [CROSSING_W-1:0] crossing,
    input logic [NUM_COLUMNS-1:0] column_valid,
    input logic [NUM_COLUMNS-1:0][RECORD_W-1:0] column_record,
    output logic [NUM_COLUMNS-1:0] column_credit,
    input logic trigger_valid,
    input logic [TAG_W-1:0] trigger_tag,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr,

    // compressor
    output logic cluster_ready,
    output logic cluster_out_valid,
    output logic cluster_out_channel,
    output logic [WORD_W-1:0] cluster_out_data,
    input logic cluster_out_credit_event,
    input logic cluster_out_credit_service,
    input logic cluster_psel,
    input logic cluster_penable,
    input logic cluster_pwrite,
    input logic [APB_ADDR_W-1:0] cluster_paddr,
    input logic [APB_DATA_W-1:0] cluster_pwdata,
    output logic [APB_DATA_W-1:0] cluster_prdata,
    output logic cluster_pready,
    output logic cluster_pslverr,

    // link between the two, observed only
    output logic link_valid,
    output logic link_channel,
    output logic [WORD_W-1:0] link_data,
    output logic link_credit_event,
    output logic link_credit_service
);

  logic out_valid;
  logic out_channel;
  logic [WORD_W-1:0] out_data;
  logic out_credit_event;
  logic out_credit_service;

  khb_top #(
      .TRIPLICATE(TRIPLICATE),
      .SCRUBBER  (SCRUBBER)
  ) u_hit_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .crossing(crossing),
      .column_valid(column_valid),
      .column_record(column_record),
      .column_credit(column_credit),
      .trigger_valid(trigger_valid),
      .trigger_tag(trigger_tag),
      .out_valid(out_valid),
      .out_channel(out_channel),
      .out_data(out_data),
      .out_credit_event(out_credit_event),
      .out_credit_service(out_credit_service),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  khb_cluster_top #(
      .TRIPLICATE(TRIPLICATE)
  ) u_compressor (
      .clk(clk),
      .rst_n(rst_n),
      .in_ready(ready),
      .in_valid(out_valid),
      .in_channel(out_channel),
      .in_data(out_data),
      .in_credit_event(out_credit_event),
      .in_credit_service(out_credit_service),
      .ready(cluster_ready),
      .out_valid(cluster_out_valid),
      .out_channel(cluster_out_channel),
      .out_data(cluster_out_data),
      .out_credit_event(cluster_out_credit_event),
      .out_credit_service(cluster_out_credit_service),
      .psel(cluster_psel),
      .penable(cluster_penable),
      .pwrite(cluster_pwrite),
      .paddr(cluster_paddr),
      .pwdata(cluster_pwdata),
      .prdata(cluster_prdata),
      .pready(cluster_pready),
      .pslverr(cluster_pslverr)
  );

  assign link_valid = out_valid;
  assign link_channel = out_channel;
  assign link_data = out_data;
  assign link_credit_event = out_credit_event;
  assign link_credit_service = out_credit_service;

endmodule
