module khb_cluster_regs
  import khb_pkg::*;
  import khb_cluster_pkg::*;
#(
    parameter bit TRIPLICATE = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // apb
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr,

    // block state
    input logic started,
    input logic compress_active,
    input logic mode_pending,
    input cluster_counts_t counts,

    // control
    output logic compress_request,
    output logic ready
);

  // register addresses
  localparam logic [APB_ADDR_W-1:0] ADDRESS_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDRESS_STATUS = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDRESS_CONTROL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDRESS_COUNTERS = 12'h040;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4B48_4301;
  localparam int STATUS_READY = 0;
  localparam int STATUS_OVERFLOW_ERROR = 1;
  localparam int STATUS_CREDIT_ERROR = 2;
  localparam int STATUS_FORMAT_ERROR = 3;
  localparam int STATUS_PARITY_ERROR = 4;
  localparam int STATUS_STARTED = 5;
  localparam int STATUS_COMPRESS_ACTIVE = 6;
  localparam int STATUS_MODE_PENDING = 7;
  localparam int CONTROL_COMPRESS = 0;

  // counters, in register map order
  typedef enum int {
    COUNT_EVENTS = 0,
    COUNT_RECORDS_IN = 1,
    COUNT_CLUSTERS = 2,
    COUNT_RAW_FIELDS = 3,
    COUNT_OVERFLOW_RECORDS = 4,
    COUNT_EMPTY_FIELDS = 5,
    COUNT_PAYLOAD_WORDS = 6,
    COUNT_FORMAT_ERRORS = 7,
    COUNT_OVERFLOW_ERRORS = 8,
    COUNT_PARITY_ERRORS = 9,
    COUNT_CREDIT_ERRORS = 10,
    COUNT_VOTE_DISAGREEMENTS = 11
  } counter_e;

  localparam int COUNTERS = 12;
  localparam int COUNTER_W = 16;
  localparam int COUNTER_INDEX_W = $clog2(COUNTERS);
  localparam int AMOUNT_W = 3;

  typedef struct packed {
    logic valid;
    logic [COUNTER_INDEX_W-1:0] index;
  } counter_slot_t;

  function automatic counter_slot_t counter_slot(input logic [APB_ADDR_W-1:0] address);
    counter_slot_t slot;
    slot.index = address[5:2];
    slot.valid = (address[APB_ADDR_W-1:6] == ADDRESS_COUNTERS[APB_ADDR_W-1:6]) &&
        (address[1:0] == 2'b00) && (slot.index < COUNTER_INDEX_W'(COUNTERS));
    return slot;
  endfunction

  function automatic logic [COUNTER_W-1:0] count_up(input logic [COUNTER_W-1:0] value,
                                                    input logic [AMOUNT_W-1:0] amount);
    logic [COUNTER_W:0] sum;
    sum = {1'b0, value} + (COUNTER_W + 1)'(amount);
    return sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
  endfunction

  logic access;
  logic access_error;
  logic write_commit;

  logic [APB_DATA_W-1:0] read_value;
  logic read_mapped;
  counter_slot_t read_counter;

  logic write_status;
  logic write_control;
  logic write_allowed;
  logic write_in_range;
  counter_slot_t write_counter;

  logic control_value;
  logic control_next;
  logic control_disagree;
  logic ready_disagree;

  logic overflow_error_seen;
  logic credit_error_seen;
  logic format_error_seen;
  logic parity_error_seen;

  logic [AMOUNT_W-1:0] counter_amount[COUNTERS];
  logic [COUNTER_W-1:0] counter[COUNTERS];

  // access phase
  // Pready is low during reset so that no transfer completes into registers being cleared.
  assign access = psel && penable;
  assign pready = rst_n;
  assign pslverr = access && pready && access_error;
  assign write_commit = access && pready && pwrite && !access_error;
  assign access_error = pwrite ? (!write_allowed || !write_in_range) : !read_mapped;

  // read mux
  always_comb begin
    read_counter = counter_slot(paddr);
    read_mapped  = 1'b1;
    read_value   = '0;
    if (read_counter.valid) begin
      read_value = APB_DATA_W'(counter[read_counter.index]);
    end else begin
      unique case (paddr)
        ADDRESS_ID: read_value = ID_VALUE;
        ADDRESS_STATUS: begin
          read_value[STATUS_READY] = ready;
          read_value[STATUS_OVERFLOW_ERROR] = overflow_error_seen;
          read_value[STATUS_CREDIT_ERROR] = credit_error_seen;
          read_value[STATUS_FORMAT_ERROR] = format_error_seen;
          read_value[STATUS_PARITY_ERROR] = parity_error_seen;
          read_value[STATUS_STARTED] = started;
          read_value[STATUS_COMPRESS_ACTIVE] = compress_active;
          read_value[STATUS_MODE_PENDING] = mode_pending;
        end
        ADDRESS_CONTROL: read_value[CONTROL_COMPRESS] = control_value;
        default: read_mapped = 1'b0;
      endcase
    end
  end

  assign prdata = read_value;

  // write decode
  always_comb begin
    write_counter  = counter_slot(paddr);
    write_status   = (paddr == ADDRESS_STATUS);
    write_control  = (paddr == ADDRESS_CONTROL);
    write_allowed  = write_counter.valid || write_status || write_control;
    write_in_range = !write_control || (pwdata[APB_DATA_W-1:CONTROL_COMPRESS+1] == '0);
  end

  // control
  assign control_next = (write_commit && write_control) ? pwdata[CONTROL_COMPRESS] : control_value;

  khb_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b1),
      .TRIPLICATE(TRIPLICATE)
  ) u_control (
      .clk(clk),
      .rst_n(rst_n),
      .next(control_next),
      .value(control_value),
      .disagree(control_disagree)
  );

  assign compress_request = control_value;

  // The flag loads a constant, so it is low in reset and in the first cycle after it, and an
  // upset copy is rewritten at the next edge.
  khb_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b0),
      .TRIPLICATE(TRIPLICATE)
  ) u_ready (
      .clk(clk),
      .rst_n(rst_n),
      .next(1'b1),
      .value(ready),
      .disagree(ready_disagree)
  );

  // status
  // A new error in the cycle of a clearing write stays set, so that no error goes unseen.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow_error_seen <= 1'b0;
      credit_error_seen   <= 1'b0;
      format_error_seen   <= 1'b0;
      parity_error_seen   <= 1'b0;
    end else begin
      overflow_error_seen <= counts.overflow_error ||
          (overflow_error_seen && !(write_commit && write_status && pwdata[STATUS_OVERFLOW_ERROR]));
      credit_error_seen <= (|counts.credit_error) ||
          (credit_error_seen && !(write_commit && write_status && pwdata[STATUS_CREDIT_ERROR]));
      format_error_seen <= (|counts.format_error) ||
          (format_error_seen && !(write_commit && write_status && pwdata[STATUS_FORMAT_ERROR]));
      parity_error_seen <= (|counts.parity_error) ||
          (parity_error_seen && !(write_commit && write_status && pwdata[STATUS_PARITY_ERROR]));
    end
  end

  // counter amounts
  always_comb begin
    counter_amount[COUNT_EVENTS] = AMOUNT_W'(counts.event_sent);
    counter_amount[COUNT_RECORDS_IN] = AMOUNT_W'(counts.record_in);
    counter_amount[COUNT_CLUSTERS] = AMOUNT_W'(counts.cluster_field);
    counter_amount[COUNT_RAW_FIELDS] = AMOUNT_W'(counts.raw_field);
    counter_amount[COUNT_OVERFLOW_RECORDS] = AMOUNT_W'(counts.overflow_record);
    counter_amount[COUNT_EMPTY_FIELDS] = AMOUNT_W'(counts.empty_field);
    counter_amount[COUNT_PAYLOAD_WORDS] = AMOUNT_W'(counts.payload_word);
    counter_amount[COUNT_FORMAT_ERRORS] = AMOUNT_W'(counts.format_error[0]) +
        AMOUNT_W'(counts.format_error[1]);
    counter_amount[COUNT_OVERFLOW_ERRORS] = AMOUNT_W'(counts.overflow_error);
    counter_amount[COUNT_PARITY_ERRORS] = AMOUNT_W'(counts.parity_error[0]) +
        AMOUNT_W'(counts.parity_error[1]) + AMOUNT_W'(counts.parity_error[2]) +
        AMOUNT_W'(counts.parity_error[3]);
    counter_amount[COUNT_CREDIT_ERRORS] = AMOUNT_W'(counts.credit_error[0]) +
        AMOUNT_W'(counts.credit_error[1]);
    counter_amount[COUNT_VOTE_DISAGREEMENTS] = AMOUNT_W'(counts.vote_disagree ||
                                                         control_disagree || ready_disagree);
  end

  // A write clears the counter and drops an event of the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < COUNTERS; index++) begin
        counter[index] <= '0;
      end
    end else begin
      for (int index = 0; index < COUNTERS; index++) begin
        if (write_commit && write_counter.valid && (write_counter.index == COUNTER_INDEX_W'(index)))
        begin
          counter[index] <= '0;
        end else if (counter_amount[index] != '0) begin
          counter[index] <= count_up(counter[index], counter_amount[index]);
        end
      end
    end
  end

endmodule
