module khb_ram_harness (
    input logic clk,
    input logic rst_n,

    input logic large_enable,
    input logic large_write,
    input logic [9:0] large_address,
    input logic [46:0] large_write_data,
    output logic [46:0] large_read_data,

    input logic small_enable,
    input logic small_write,
    input logic [3:0] small_address,
    input logic [7:0] small_write_data,
    output logic [7:0] small_read_data,

    input logic wide_read_enable,
    input logic [8:0] wide_read_address,
    output logic [103:0] wide_read_data,
    input logic wide_write_enable,
    input logic [8:0] wide_write_address,
    input logic [103:0] wide_write_data,

    input logic narrow_read_enable,
    input logic [3:0] narrow_read_address,
    output logic [7:0] narrow_read_data,
    input logic narrow_write_enable,
    input logic [3:0] narrow_write_address,
    input logic [7:0] narrow_write_data
);

  // one-port, above and below the macro size
  khb_ram_1p #(
      .DEPTH(1024),
      .WIDTH(47)
  ) u_large (
      .clk(clk),
      .enable(large_enable),
      .write(large_write),
      .address(large_address),
      .write_data(large_write_data),
      .read_data(large_read_data)
  );

  khb_ram_1p #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_small (
      .clk(clk),
      .enable(small_enable),
      .write(small_write),
      .address(small_address),
      .write_data(small_write_data),
      .read_data(small_read_data)
  );

  // one read and one write port, above and below the macro size
  khb_ram_1r1w #(
      .DEPTH(512),
      .WIDTH(104)
  ) u_wide (
      .clk(clk),
      .rst_n(rst_n),
      .read_enable(wide_read_enable),
      .read_address(wide_read_address),
      .read_data(wide_read_data),
      .write_enable(wide_write_enable),
      .write_address(wide_write_address),
      .write_data(wide_write_data)
  );

  khb_ram_1r1w #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_narrow (
      .clk(clk),
      .rst_n(rst_n),
      .read_enable(narrow_read_enable),
      .read_address(narrow_read_address),
      .read_data(narrow_read_data),
      .write_enable(narrow_write_enable),
      .write_address(narrow_write_address),
      .write_data(narrow_write_data)
  );

endmodule
