module khb_timebase_miter
  import khb_pkg::*;
#(
    localparam int COPIES = 3,
    localparam int COPY_W = $clog2(COPIES),
    localparam int REGISTERS = 4,
    localparam int REGISTER_W = $clog2(REGISTERS)
) (
    input logic clk,
    input logic rst_n,
    input logic [CROSSING_W-1:0] latency_next,
    input logic expiry_advance,

    // one deposit per cycle into one copy of one register of the upset instance
    input logic deposit_valid,
    input logic [REGISTER_W-1:0] deposit_register,
    input logic [COPY_W-1:0] deposit_copy,
    input logic [CROSSING_W-1:0] deposit_value
);

  localparam logic [REGISTER_W-1:0] PHASE_REGISTER = 2'd0;
  localparam logic [REGISTER_W-1:0] WRITE_REGISTER = 2'd1;
  localparam logic [REGISTER_W-1:0] TRIGGER_REGISTER = 2'd2;
  localparam logic [REGISTER_W-1:0] EXPIRY_REGISTER = 2'd3;

  khb_timebase_if reference_bus ();
  khb_timebase_if upset_bus ();

  logic reference_disagree;
  logic upset_disagree;

  assign reference_bus.expiry_advance = expiry_advance;
  assign upset_bus.expiry_advance = expiry_advance;

  khb_timebase #(
      .TRIPLICATE(1'b1)
  ) u_reference (
      .clk(clk),
      .rst_n(rst_n),
      .latency_next(latency_next),
      .time_bus(reference_bus),
      .pointer_disagree(reference_disagree)
  );

  khb_timebase #(
      .TRIPLICATE(1'b1)
  ) u_upset (
      .clk(clk),
      .rst_n(rst_n),
      .latency_next(latency_next),
      .time_bus(upset_bus),
      .pointer_disagree(upset_disagree)
  );

  // copy inputs of the upset instance
  // The proof script connects the D input of each copy flip-flop of u_upset to these nets, in
  // place of the next value of its khb_tmr_reg. Without a deposit they reproduce the register
  // exactly (reset value in reset, next value otherwise).
  (* keep *) logic [COPIES-1:0][PHASE_W-1:0] phase_copy_d;
  (* keep *) logic [COPIES-1:0][CROSSING_W-1:0] write_copy_d;
  (* keep *) logic [COPIES-1:0][CROSSING_W-1:0] trigger_copy_d;
  (* keep *) logic [COPIES-1:0][CROSSING_W-1:0] expiry_copy_d;

  function automatic logic deposit_here(input logic [REGISTER_W-1:0] register, input int copy);
    return deposit_valid && deposit_register == register && deposit_copy == COPY_W'(copy);
  endfunction

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    always_comb begin
      phase_copy_d[copy] = rst_n ? u_upset.u_phase.next : '0;
      if (deposit_here(PHASE_REGISTER, copy)) begin
        phase_copy_d[copy] = deposit_value[PHASE_W-1:0];
      end
    end

    always_comb begin
      write_copy_d[copy] = rst_n ? u_upset.u_write_ptr.next : '0;
      if (deposit_here(WRITE_REGISTER, copy)) begin
        write_copy_d[copy] = deposit_value;
      end
    end

    always_comb begin
      trigger_copy_d[copy] = rst_n ? u_upset.u_trigger_ptr.next : CROSSING_W'(NUM_SLOTS - 1);
      if (deposit_here(TRIGGER_REGISTER, copy)) begin
        trigger_copy_d[copy] = deposit_value;
      end
    end

    always_comb begin
      expiry_copy_d[copy] = rst_n ? u_upset.u_expiry_ptr.next : CROSSING_W'(NUM_SLOTS - 1);
      if (deposit_here(EXPIRY_REGISTER, copy)) begin
        expiry_copy_d[copy] = deposit_value;
      end
    end
  end

  // reset in the first cycle
  logic initialized;

  initial initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  always_comb begin
    if (!initialized) begin
      assume (!rst_n);
    end
  end

  // every output of the unit equal
  logic outputs_equal;

  assign outputs_equal = reference_bus.phase == upset_bus.phase &&
      reference_bus.boundary == upset_bus.boundary && reference_bus.settle == upset_bus.settle &&
      reference_bus.write_ptr == upset_bus.write_ptr &&
      reference_bus.trigger_ptr == upset_bus.trigger_ptr &&
      reference_bus.expiry_ptr == upset_bus.expiry_ptr;

  always_comb begin
    if (initialized) begin
      assert (outputs_equal);
    end
  end

  // each register of the upset instance holds at most one wrong copy
  logic [REGISTERS-1:0] single_wrong_copy;

  function automatic logic at_most_one(input logic [COPIES-1:0] wrong);
    return (wrong & (wrong - 1'b1)) == '0;
  endfunction

  assign single_wrong_copy[PHASE_REGISTER] = at_most_one(
      {
        u_upset.u_phase.copy[2] != u_reference.phase,
        u_upset.u_phase.copy[1] != u_reference.phase,
        u_upset.u_phase.copy[0] != u_reference.phase
      }
  );
  assign single_wrong_copy[WRITE_REGISTER] = at_most_one(
      {
        u_upset.u_write_ptr.copy[2] != u_reference.write_ptr,
        u_upset.u_write_ptr.copy[1] != u_reference.write_ptr,
        u_upset.u_write_ptr.copy[0] != u_reference.write_ptr
      }
  );
  assign single_wrong_copy[TRIGGER_REGISTER] = at_most_one(
      {
        u_upset.u_trigger_ptr.copy[2] != u_reference.trigger_ptr,
        u_upset.u_trigger_ptr.copy[1] != u_reference.trigger_ptr,
        u_upset.u_trigger_ptr.copy[0] != u_reference.trigger_ptr
      }
  );
  assign single_wrong_copy[EXPIRY_REGISTER] = at_most_one(
      {
        u_upset.u_expiry_ptr.copy[2] != u_reference.expiry_ptr,
        u_upset.u_expiry_ptr.copy[1] != u_reference.expiry_ptr,
        u_upset.u_expiry_ptr.copy[0] != u_reference.expiry_ptr
      }
  );

  always_comb begin
    if (initialized) begin
      assert (&single_wrong_copy);
      assert (!reference_disagree);
    end
  end

  // the deposit lands
  always_comb begin
    if (initialized) begin
      cover (upset_disagree);
    end
  end

endmodule
