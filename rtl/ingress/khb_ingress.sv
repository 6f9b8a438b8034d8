module khb_ingress
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ready,
    input logic [NUM_COLUMNS-1:0] column_valid,
    input logic [NUM_COLUMNS-1:0][RECORD_W-1:0] column_record,
    output logic [NUM_COLUMNS-1:0] column_credit,
    khb_stream_if.source record_bus,
    output logic [COLUMN_W:0] protocol_errors
);

  localparam int FIFO_COUNT_W = $clog2(COLUMN_CREDITS + 1);
  localparam int GRANT_COUNT_W = $clog2(COLUMN_CREDITS);

  logic ready_previous;
  logic [GRANT_COUNT_W-1:0] grants_left;
  logic granting;
  logic fifo_rst_n;
  logic [NUM_COLUMNS-1:0][COLUMN_CREDIT_W-1:0] credits;
  logic [NUM_COLUMNS-1:0] accepted;
  logic [NUM_COLUMNS-1:0] violation;
  logic [NUM_COLUMNS-1:0] fifo_empty;
  logic [NUM_COLUMNS-1:0] fifo_full;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker only
  logic [NUM_COLUMNS-1:0][FIFO_COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_COLUMNS-1:0][RECORD_W-1:0] head_record;
  logic [NUM_COLUMNS-1:0] pop;
  logic [NUM_COLUMNS-1:0] credit_return;
  logic [NUM_COLUMNS-1:0] grant;
  logic [COLUMN_W-1:0] grant_index;
  logic any_waiting;
  logic take;
  logic [COLUMN_W:0] violations_now;
  column_record_t offered;

  // start-up credit grant
  // The grant runs in the four cycles that follow the cycle in which ready rose, and the
  // record bus stays idle meanwhile so that a credit return can never fall on a grant cycle.
  assign granting = (ready && !ready_previous) || grants_left != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_previous <= 1'b0;
      grants_left <= '0;
    end else begin
      ready_previous <= ready;
      if (!ready) begin
        grants_left <= '0;
      end else if (!ready_previous) begin
        grants_left <= GRANT_COUNT_W'(COLUMN_CREDITS - 1);
      end else if (grants_left != '0) begin
        grants_left <= grants_left - 1'b1;
      end
    end
  end

  // credit check
  always_comb begin
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      accepted[column] = column_valid[column] && ready && credits[column] != '0 &&
          !fifo_full[column];
      violation[column] = column_valid[column] && !accepted[column];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits <= '0;
    end else begin
      for (int column = 0; column < NUM_COLUMNS; column++) begin
        if (!ready) begin
          credits[column] <= '0;
        end else begin
          credits[column] <= credits[column] + COLUMN_CREDIT_W'(column_credit[column]) -
              COLUMN_CREDIT_W'(accepted[column]);
        end
      end
    end
  end

  // column fifos
  // Senders drop their credits while ready is low, so the fifos are emptied then as well.
  assign fifo_rst_n = rst_n && ready;

  for (genvar column = 0; column < NUM_COLUMNS; column++) begin : g_column
    khb_fifo #(
        .WIDTH(RECORD_W),
        .DEPTH(COLUMN_CREDITS)
    ) u_fifo (
        .clk(clk),
        .rst_n(fifo_rst_n),
        .push(accepted[column]),
        .push_data(column_record[column]),
        .pop(pop[column]),
        .pop_data(head_record[column]),
        .empty(fifo_empty[column]),
        .full(fifo_full[column]),
        .count(fifo_count[column])
    );
  end

  // round robin onto the record bus
  khb_rr_arbiter #(
      .N(NUM_COLUMNS)
  ) u_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(~fifo_empty),
      .advance(take),
      .grant(grant),
      .grant_index(grant_index),
      .any(any_waiting)
  );

  assign offered.column = grant_index;
  assign offered.record = head_record[grant_index];

  assign record_bus.valid = any_waiting && ready && !granting;
  assign record_bus.data = offered;
  assign take = record_bus.valid && record_bus.ready;
  assign pop = take ? grant : '0;

  // credit return and start-up grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_return <= '0;
    end else if (!ready) begin
      credit_return <= '0;
    end else if (granting) begin
      credit_return <= '1;
    end else begin
      credit_return <= pop;
    end
  end

  assign column_credit = ready ? credit_return : '0;

  // protocol errors
  // Every column can break the protocol in the same cycle, so the count of the cycle is passed
  // on and PROTOCOL_ERRORS adds it whole.
  always_comb begin
    violations_now = '0;
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      violations_now = violations_now + (COLUMN_W + 1)'(violation[column]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      protocol_errors <= '0;
    end else begin
      protocol_errors <= violations_now;
    end
  end

endmodule
