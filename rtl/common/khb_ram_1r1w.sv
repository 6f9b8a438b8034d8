module khb_ram_1r1w #(
    parameter int DEPTH = 512,
    parameter int WIDTH = 32,
    localparam int AW = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic read_enable,
    input logic [AW-1:0] read_address,
    output logic [WIDTH-1:0] read_data,
    input logic write_enable,
    input logic [AW-1:0] write_address,
    input logic [WIDTH-1:0] write_data
);

`ifndef KHB_FAKERAM

  logic [WIDTH-1:0] memory[DEPTH]  /* verilator public_flat_rw */;
  logic ports_meet;

  assign ports_meet = write_enable && write_address == read_address;

  // The macros leave a read of the address being written undefined, so the model returns X
  // there and any reliance on the old or new word shows up in simulation.
  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_data <= ports_meet ? 'x : memory[read_address];
    end
    if (write_enable) begin
      memory[write_address] <= write_data;
    end
  end

`else

  // platform macro tiles
  localparam int MACRO_DEPTH = 128;
  localparam int MACRO_WIDTH = 64;
  localparam int MACRO_ADDRESS_W = $clog2(MACRO_DEPTH);
  localparam int MAX_FLOP_BITS = 4096;

  if (DEPTH * WIDTH > MAX_FLOP_BITS) begin : g_macro
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROWS-1:0][COLUMNS*MACRO_WIDTH-1:0] tile_data;
    logic [COLUMNS*MACRO_WIDTH-1:0] padded_write;
    logic [ROW_W-1:0] read_row_now;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;
    logic [WIDTH-1:0] selected;
    logic read_done;
    logic [WIDTH-1:0] held;

    assign padded_write = (COLUMNS * MACRO_WIDTH)'(write_data);
    assign read_row_now = (ROWS > 1) ? ROW_W'(read_address >> MACRO_ADDRESS_W) : '0;
    assign write_row = (ROWS > 1) ? ROW_W'(write_address >> MACRO_ADDRESS_W) : '0;

    for (genvar tile_row = 0; tile_row < ROWS; tile_row++) begin : g_row
      for (genvar tile_column = 0; tile_column < COLUMNS; tile_column++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk(clk),
            .wclk(clk),
            .ren_in(read_enable && read_row_now == ROW_W'(tile_row)),
            .raddr_in(MACRO_ADDRESS_W'(read_address)),
            .rdata_out(tile_data[tile_row][tile_column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in(write_enable && write_row == ROW_W'(tile_row)),
            .waddr_in(MACRO_ADDRESS_W'(write_address)),
            .wdata_in(padded_write[tile_column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in('1)
        );
      end
    end

    // The macro output is not defined after an idle cycle, so the last word read is held here.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_done <= 1'b0;
      end else begin
        read_done <= read_enable;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_row <= read_row_now;
      end
      if (read_done) begin
        held <= read_data;
      end
    end

    always_comb begin
      selected = '0;
      for (int tile_row = 0; tile_row < ROWS; tile_row++) begin
        if (read_row == ROW_W'(tile_row)) begin
          selected = tile_data[tile_row][WIDTH-1:0];
        end
      end
    end

    assign read_data = read_done ? selected : held;
  end else begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= (write_enable && write_address == read_address) ? 'x : memory[read_address];
      end
      if (write_enable) begin
        memory[write_address] <= write_data;
      end
    end
  end

`endif

endmodule
