module khb_bank_free_list
  import khb_pkg::*;
#(
    parameter int DEPTH = BANK_DEPTH,
    localparam int FREE_COUNT_W = $clog2(BANK_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic sweep_last,
    input logic rebuild_start,
    input logic quarantined,
    input logic splice_grant,
    input logic splice_to_empty,
    input logic splice_link_write,
    input list_t splice_list,
    input logic pop_grant,
    input logic link2_pop,
    input logic link2_uncorrectable,
    input logic [ENTRY_W-1:0] link2_next,
    input logic [ENTRY_W-1:0] link2_entry,
    output logic [ENTRY_W-1:0] free_head,
    output logic [ENTRY_W-1:0] free_tail,
    output logic [FREE_COUNT_W-1:0] free_count,
    output logic head_pending,
    output logic state_error,
    output logic [BANK_STATE_COUNT_W-1:0] state_corrected,
    output logic [BANK_STATE_COUNT_W-1:0] state_uncorrectable
);

  localparam logic [ENTRY_W-1:0] LAST_ENTRY = ENTRY_W'(DEPTH - 1);
  localparam logic [FREE_COUNT_W-1:0] FULL_COUNT = FREE_COUNT_W'(DEPTH);

  logic [ENTRY_W-1:0] free_head_next;
  logic free_head_load;
  logic free_head_corrected;
  logic free_head_uncorrectable;
  logic [ENTRY_W-1:0] free_tail_next;
  logic free_tail_load;
  logic free_tail_corrected;
  logic free_tail_uncorrectable;
  logic [FREE_COUNT_W-1:0] free_count_next;
  logic free_count_load;
  logic free_count_corrected;
  logic free_count_uncorrectable;
  logic [FREE_LIST_REGISTERS-1:0] register_uncorrectable;
  logic [FREE_LIST_REGISTERS-1:0] register_uncorrectable_seen;
  logic [FREE_LIST_REGISTERS-1:0] register_uncorrectable_first;

  // next head, tail and count
  always_comb begin
    free_head_load = 1'b0;
    free_head_next = '0;
    if (sweep_last || quarantined) begin
      free_head_load = 1'b1;
    end else if (splice_to_empty) begin
      free_head_load = 1'b1;
      free_head_next = splice_list.head;
    end else if (link2_pop && !link2_uncorrectable) begin
      free_head_load = 1'b1;
      free_head_next = link2_next;
      if (splice_link_write && free_tail == link2_entry) begin
        free_head_next = splice_list.head;
      end
    end
  end

  always_comb begin
    free_tail_load = 1'b0;
    free_tail_next = '0;
    if (sweep_last) begin
      free_tail_load = 1'b1;
      free_tail_next = LAST_ENTRY;
    end else if (quarantined) begin
      free_tail_load = 1'b1;
    end else if (splice_grant) begin
      free_tail_load = 1'b1;
      free_tail_next = splice_list.tail;
    end
  end

  always_comb begin
    free_count_load = 1'b0;
    free_count_next = '0;
    if (sweep_last) begin
      free_count_load = 1'b1;
      free_count_next = FULL_COUNT;
    end else if (quarantined) begin
      free_count_load = 1'b1;
    end else if (splice_grant) begin
      free_count_load = 1'b1;
      free_count_next = free_count + FREE_COUNT_W'(splice_list.count);
    end else if (pop_grant) begin
      free_count_load = 1'b1;
      free_count_next = free_count - 1'b1;
    end
  end

  // coded registers
  khb_coded_reg #(
      .WIDTH(ENTRY_W),
      .RESET_VALUE('0)
  ) u_free_head (
      .clk(clk),
      .rst_n(rst_n),
      .load(free_head_load),
      .next(free_head_next),
      .value(free_head),
      .corrected(free_head_corrected),
      .uncorrectable(free_head_uncorrectable)
  );

  khb_coded_reg #(
      .WIDTH(ENTRY_W),
      .RESET_VALUE('0)
  ) u_free_tail (
      .clk(clk),
      .rst_n(rst_n),
      .load(free_tail_load),
      .next(free_tail_next),
      .value(free_tail),
      .corrected(free_tail_corrected),
      .uncorrectable(free_tail_uncorrectable)
  );

  khb_coded_reg #(
      .WIDTH(FREE_COUNT_W),
      .RESET_VALUE('0)
  ) u_free_count (
      .clk(clk),
      .rst_n(rst_n),
      .load(free_count_load),
      .next(free_count_next),
      .value(free_count),
      .corrected(free_count_corrected),
      .uncorrectable(free_count_uncorrectable)
  );

  // codewords found in this cycle
  assign register_uncorrectable = {
    free_count_uncorrectable, free_tail_uncorrectable, free_head_uncorrectable
  };
  assign state_error = register_uncorrectable != '0;
  assign state_corrected = BANK_STATE_COUNT_W'(free_head_corrected) +
      BANK_STATE_COUNT_W'(free_tail_corrected) + BANK_STATE_COUNT_W'(free_count_corrected);

  // An uncorrectable register keeps its bits until it is next loaded, which during a relink
  // sweep is the last sweep write, so it is counted only in the cycle it is first found.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      register_uncorrectable_seen <= '0;
    end else begin
      register_uncorrectable_seen <= register_uncorrectable;
    end
  end

  assign register_uncorrectable_first = register_uncorrectable & ~register_uncorrectable_seen;
  assign state_uncorrectable = BANK_STATE_COUNT_W'($countones(register_uncorrectable_first));

  // head known again once the popped link word is back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_pending <= 1'b0;
    end else if (sweep_last || rebuild_start || splice_to_empty) begin
      head_pending <= 1'b0;
    end else if (pop_grant) begin
      head_pending <= 1'b1;
    end else if (link2_pop || quarantined) begin
      head_pending <= 1'b0;
    end
  end

endmodule
