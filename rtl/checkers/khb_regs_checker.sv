module khb_regs_checker
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic pready,
    input logic pslverr,
    input logic reply_valid,
    input logic reply_ready,
    input logic report_request,
    input logic [PHASE_W-1:0] phase,
    input config_t next_config,
    input config_t active_config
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

  localparam logic [APB_ADDR_W-1:0] ADDRESS_READBACK = 12'h020;

  localparam logic [APB_ADDR_W-1:0] ADDRESS_REPORT = 12'h024;

  logic access;
  logic waiting;
  logic read_first;
  logic report_write;
  logic phase_last;

  // previous cycle
  logic running;
  logic setup_or_waiting_previous;
  logic waiting_previous;
  logic read_waiting_previous;
  logic read_first_previous;
  logic report_write_previous;
  logic phase_last_previous;
  logic pwrite_previous;
  logic [APB_ADDR_W-1:0] paddr_previous;
  logic [APB_DATA_W-1:0] pwdata_previous;
  config_t active_previous;
  config_t next_previous;

  assign access = psel && penable;
  assign waiting = access && !pready;
  assign report_write = access && pready && pwrite && !pslverr && (paddr == ADDRESS_REPORT);
  assign phase_last = (phase == PHASE_W'(PHASES - 1));

  // A read that waited in a reset cycle starts again in the first cycle after reset.
  assign read_first = access && !pwrite && !(running && read_waiting_previous);

  always_ff @(posedge clk) begin
    running <= rst_n;
    setup_or_waiting_previous <= (psel && !penable) || waiting;
    waiting_previous <= waiting;
    read_waiting_previous <= waiting && !pwrite;
    read_first_previous <= read_first;
    report_write_previous <= report_write;
    phase_last_previous <= phase_last;
    pwrite_previous <= pwrite;
    paddr_previous <= paddr;
    pwdata_previous <= pwdata;
    active_previous <= active_config;
    next_previous <= next_config;
  end

  // apb protocol seen from the master
  enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) penable |-> psel);

  access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (running && access) |-> setup_or_waiting_previous);

  request_stable_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (running && waiting_previous) |->
      access && (paddr == paddr_previous) && (pwrite == pwrite_previous) &&
      (pwdata == pwdata_previous));

  // slave responses
  error_only_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pslverr |-> access && pready);

  wait_only_for_readback_or_first_read_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      waiting |-> (pwrite && (paddr == ADDRESS_READBACK) && !reply_ready) || read_first);

  // one wait state on every read
  read_waits_in_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) read_first |-> !pready);

  read_completes_in_second_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (running && read_first_previous) |-> access && !pwrite && pready);

  ready_low_in_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !pready && !pslverr);

  reply_only_from_readback :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      reply_valid |-> access && pwrite && (paddr == ADDRESS_READBACK));

  reply_pushed_on_completion :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (access && pwrite && (paddr == ADDRESS_READBACK) && pready && !pslverr) ==
      (reply_valid && reply_ready));

  report_after_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      running |-> (report_request == report_write_previous));

  // configuration in force only from a boundary
  active_changes_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (running && (active_config != active_previous)) |-> phase_last_previous);

  active_copies_shadow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (running && phase_last_previous) |-> (active_config == next_previous));

  shadow_values_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (next_config.latency >= CROSSING_W'(LATENCY_MIN)) &&
      (next_config.latency <= CROSSING_W'(LATENCY_MAX)));

endmodule

bind khb_regs khb_regs_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pready(pready),
    .pslverr(pslverr),
    .reply_valid(reply_bus.valid),
    .reply_ready(reply_bus.ready),
    .report_request(report_request),
    .phase(time_bus.phase),
    .next_config(next_config),
    .active_config(active_config)
);
