module khb_cluster_regs_checker
  import khb_pkg::*;
  import khb_cluster_pkg::*;
#(
    localparam int COUNTERS  = 12,
    localparam int COUNTER_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W-1:0] prdata,
    input logic pready,
    input logic pslverr,
    input logic ready,
    input logic compress_request,
    input cluster_counts_t counts,
    input logic own_disagree,
    input logic [3:0] error_seen,
    input logic [COUNTER_W-1:0] counter[COUNTERS]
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

  localparam logic [APB_ADDR_W-1:0] ADDRESS_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDRESS_STATUS = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDRESS_CONTROL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDRESS_FIRST_COUNTER = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDRESS_LAST_COUNTER = 12'h06C;
  localparam int STATUS_FIRST_W1C = 1;
  localparam int AMOUNT_W = 3;
  localparam logic [COUNTER_W-1:0] COUNTER_MAX = '1;

  logic access;
  logic completes;
  logic counter_address;
  logic expected_error;
  logic [3:0] error_pulse;
  logic [3:0] error_cleared;
  logic [AMOUNT_W-1:0] amount[COUNTERS];

  // previous cycle
  logic running;
  logic control_write_previous;
  logic control_value_previous;
  logic compress_request_previous;
  logic [3:0] error_pulse_previous;
  logic [3:0] error_seen_previous;
  logic [3:0] error_cleared_previous;
  logic [COUNTERS-1:0] cleared_previous;
  logic [AMOUNT_W-1:0] amount_previous[COUNTERS];
  logic [COUNTER_W-1:0] counter_previous[COUNTERS];

  assign access = psel && penable;
  assign completes = access && pready;
  assign counter_address = (paddr >= ADDRESS_FIRST_COUNTER) && (paddr <= ADDRESS_LAST_COUNTER) &&
      (paddr[1:0] == 2'b00);

  // reference decode of the register map
  always_comb begin
    if (!pwrite) begin
      expected_error = !(counter_address || (paddr == ADDRESS_ID) || (paddr == ADDRESS_STATUS) ||
                         (paddr == ADDRESS_CONTROL));
    end else if (paddr == ADDRESS_CONTROL) begin
      expected_error = pwdata[APB_DATA_W-1:1] != '0;
    end else begin
      expected_error = !(counter_address || (paddr == ADDRESS_STATUS));
    end
  end

  // pulses of each counter, in register map order
  always_comb begin
    amount[0]  = AMOUNT_W'(counts.event_sent);
    amount[1]  = AMOUNT_W'(counts.record_in);
    amount[2]  = AMOUNT_W'(counts.cluster_field);
    amount[3]  = AMOUNT_W'(counts.raw_field);
    amount[4]  = AMOUNT_W'(counts.overflow_record);
    amount[5]  = AMOUNT_W'(counts.empty_field);
    amount[6]  = AMOUNT_W'(counts.payload_word);
    amount[7]  = AMOUNT_W'($countones(counts.format_error));
    amount[8]  = AMOUNT_W'(counts.overflow_error);
    amount[9]  = AMOUNT_W'($countones(counts.parity_error));
    amount[10] = AMOUNT_W'($countones(counts.credit_error));
    amount[11] = AMOUNT_W'(counts.vote_disagree || own_disagree);
  end

  assign error_pulse = {
    |counts.parity_error, |counts.format_error, |counts.credit_error, counts.overflow_error
  };
  assign error_cleared = (completes && pwrite && (paddr == ADDRESS_STATUS)) ?
      pwdata[STATUS_FIRST_W1C+:4] : '0;

  always_ff @(posedge clk) begin
    running <= rst_n;
    control_write_previous <= completes && pwrite && !expected_error && (paddr == ADDRESS_CONTROL);
    control_value_previous <= pwdata[0];
    compress_request_previous <= compress_request;
    error_pulse_previous <= error_pulse;
    error_seen_previous <= error_seen;
    error_cleared_previous <= error_cleared;
    for (int index = 0; index < COUNTERS; index++) begin
      cleared_previous[index] <= completes && pwrite &&
          (paddr == ADDRESS_FIRST_COUNTER + APB_ADDR_W'(4 * index));
      amount_previous[index] <= amount[index];
      counter_previous[index] <= counter[index];
    end
  end

  // apb
  ready_outside_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) pready == rst_n);

  error_only_on_completion :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pslverr |-> completes);

  error_matches_map :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      completes |-> (pslverr == expected_error));

  identifier_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (completes && !pwrite && (paddr == ADDRESS_ID)) |-> (prdata == 32'h4B48_4301));

  // control and the ready flag
  ready_from_second_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ready == running);

  control_changes_only_on_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      running |-> (compress_request ==
                   (control_write_previous ? control_value_previous : compress_request_previous)));

  // sticky status bits
  error_bit_set_by_error :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      running |-> (error_seen ==
                   (error_pulse_previous | (error_seen_previous & ~error_cleared_previous))));

  // counters
  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    counter_cleared_by_write :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (running && cleared_previous[index]) |-> (counter[index] == '0));

    counter_adds_amount :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (running && !cleared_previous[index] &&
         ({1'b0, counter_previous[index]} + (COUNTER_W + 1)'(amount_previous[index]) <=
          {1'b0, COUNTER_MAX})) |->
        (counter[index] == counter_previous[index] + COUNTER_W'(amount_previous[index])));

    counter_saturates :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (running && !cleared_previous[index] &&
         ({1'b0, counter_previous[index]} + (COUNTER_W + 1)'(amount_previous[index]) >
          {1'b0, COUNTER_MAX})) |-> (counter[index] == COUNTER_MAX));

    counter_read :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (completes && !pwrite && (paddr == ADDRESS_FIRST_COUNTER + APB_ADDR_W'(4 * index))) |->
        (prdata == APB_DATA_W'(counter[index])));
  end

endmodule

bind khb_cluster_regs khb_cluster_regs_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .ready(ready),
    .compress_request(compress_request),
    .counts(counts),
    .own_disagree(control_disagree || ready_disagree),
    .error_seen({parity_error_seen, format_error_seen, credit_error_seen, overflow_error_seen}),
    .counter(counter)
);
