module khb_common_harness
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [39:0] data_40,
    input logic [46:0] flip_40,
    output logic [46:0] codeword_40,
    output logic [39:0] decoded_40,
    output logic corrected_40,
    output logic uncorrectable_40,

    input logic [13:0] data_14,
    input logic [19:0] flip_14,
    output logic [19:0] codeword_14,
    output logic [13:0] decoded_14,
    output logic corrected_14,
    output logic uncorrectable_14,

    input logic [95:0] data_96,
    input logic [103:0] flip_96,
    output logic [103:0] codeword_96,
    output logic [95:0] decoded_96,
    output logic corrected_96,
    output logic uncorrectable_96,

    input logic counter_enable,
    output logic [CROSSING_W-1:0] counter_value,
    output logic counter_disagree,
    output logic [CROSSING_W-1:0] single_value,
    output logic single_disagree,

    input logic coded_load,
    input logic [23:0] coded_next,
    output logic [23:0] coded_value,
    output logic coded_corrected,
    output logic coded_uncorrectable,

    input logic fifo_push,
    input logic [7:0] fifo_push_data,
    input logic fifo_pop,
    output logic [7:0] fifo_pop_data,
    output logic fifo_empty,
    output logic fifo_full,
    output logic [2:0] fifo_count,

    input logic [15:0] arbiter_request,
    input logic arbiter_advance,
    output logic [15:0] arbiter_grant,
    output logic [3:0] arbiter_grant_index,
    output logic arbiter_any,

    input logic ram_enable,
    input logic ram_write,
    input logic [3:0] ram_address,
    input logic [7:0] ram_write_data,
    output logic [7:0] ram_read_data,

    input logic regfile_read_enable,
    input logic [3:0] regfile_read_address,
    output logic [7:0] regfile_read_data,
    input logic regfile_write_enable,
    input logic [3:0] regfile_write_address,
    input logic [7:0] regfile_write_data
);

  // code under test at three widths
  khb_secded_encode #(
      .DATA_W(40)
  ) u_encode_40 (
      .data(data_40),
      .codeword(codeword_40)
  );

  khb_secded_decode #(
      .DATA_W(40)
  ) u_decode_40 (
      .codeword(codeword_40 ^ flip_40),
      .data(decoded_40),
      .corrected(corrected_40),
      .uncorrectable(uncorrectable_40)
  );

  khb_secded_encode #(
      .DATA_W(14)
  ) u_encode_14 (
      .data(data_14),
      .codeword(codeword_14)
  );

  khb_secded_decode #(
      .DATA_W(14)
  ) u_decode_14 (
      .codeword(codeword_14 ^ flip_14),
      .data(decoded_14),
      .corrected(corrected_14),
      .uncorrectable(uncorrectable_14)
  );

  khb_secded_encode #(
      .DATA_W(96)
  ) u_encode_96 (
      .data(data_96),
      .codeword(codeword_96)
  );

  khb_secded_decode #(
      .DATA_W(96)
  ) u_decode_96 (
      .codeword(codeword_96 ^ flip_96),
      .data(decoded_96),
      .corrected(corrected_96),
      .uncorrectable(uncorrectable_96)
  );

  // triplicated crossing counter
  khb_tmr_reg #(
      .WIDTH(CROSSING_W),
      .RESET_VALUE(CROSSING_W'(NUM_SLOTS - 1)),
      .TRIPLICATE(1'b1)
  ) u_counter (
      .clk(clk),
      .rst_n(rst_n),
      .next(counter_enable ? counter_value + 1'b1 : counter_value),
      .value(counter_value),
      .disagree(counter_disagree)
  );

  khb_tmr_reg #(
      .WIDTH(CROSSING_W),
      .RESET_VALUE(CROSSING_W'(NUM_SLOTS - 1)),
      .TRIPLICATE(1'b0)
  ) u_single (
      .clk(clk),
      .rst_n(rst_n),
      .next(counter_enable ? single_value + 1'b1 : single_value),
      .value(single_value),
      .disagree(single_disagree)
  );

  // coded register
  khb_coded_reg #(
      .WIDTH(24),
      .RESET_VALUE(24'h000400)
  ) u_coded (
      .clk(clk),
      .rst_n(rst_n),
      .load(coded_load),
      .next(coded_next),
      .value(coded_value),
      .corrected(coded_corrected),
      .uncorrectable(coded_uncorrectable)
  );

  // flop fifo
  khb_fifo #(
      .WIDTH(8),
      .DEPTH(4)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(fifo_push),
      .push_data(fifo_push_data),
      .pop(fifo_pop),
      .pop_data(fifo_pop_data),
      .empty(fifo_empty),
      .full(fifo_full),
      .count(fifo_count)
  );

  // round robin
  khb_rr_arbiter #(
      .N(16)
  ) u_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(arbiter_request),
      .advance(arbiter_advance),
      .grant(arbiter_grant),
      .grant_index(arbiter_grant_index),
      .any(arbiter_any)
  );

  // ram wrappers
  khb_ram_1p #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_ram (
      .clk(clk),
      .enable(ram_enable),
      .write(ram_write),
      .address(ram_address),
      .write_data(ram_write_data),
      .read_data(ram_read_data)
  );

  khb_ram_1r1w #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_regfile (
      .clk(clk),
      .rst_n(rst_n),
      .read_enable(regfile_read_enable),
      .read_address(regfile_read_address),
      .read_data(regfile_read_data),
      .write_enable(regfile_write_enable),
      .write_address(regfile_write_address),
      .write_data(regfile_write_data)
  );

endmodule
