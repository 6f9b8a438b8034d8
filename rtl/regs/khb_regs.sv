module khb_regs
  import khb_pkg::*;
(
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
    khb_timebase_if.client time_bus,
    input logic ready,
    input logic [NUM_BANKS-1:0] bank_quarantined,
    input counter_pulses_t pulses,

    // configuration
    output config_t active_config,
    output config_t next_config,

    // service channel
    khb_stream_if.source reply_bus,
    output logic report_request,
    input logic [APB_ADDR_W-1:0] report_address,
    output logic [APB_DATA_W-1:0] report_data
);

  // register addresses
  localparam logic [APB_ADDR_W-1:0] ADDRESS_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDRESS_STATUS = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDRESS_LATENCY = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDRESS_WINDOW = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDRESS_THRESHOLD = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDRESS_SCRUB_INTERVAL = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDRESS_READBACK = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDRESS_REPORT = 12'h024;

  // address pages, in units of 64 bytes
  localparam logic [5:0] PAGE_QUOTA = 6'h01;
  localparam logic [5:0] PAGE_REFUSED = 6'h02;
  localparam logic [5:0] PAGE_LATE = 6'h03;
  localparam logic [5:0] PAGE_BLOCK = 6'h04;
  localparam logic [5:0] PAGE_CORRECTED = 6'h05;
  localparam logic [5:0] PAGE_UNCORRECTABLE = 6'h06;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4B48_4201;
  localparam int STATUS_READY = 0;
  localparam int STATUS_PROTOCOL_ERROR = 1;
  localparam int STATUS_CREDIT_ERROR = 2;
  localparam int STATUS_QUARANTINED = 4;
  localparam int SCRUB_INTERVAL_W = $bits(next_config.scrub_interval);

  // counters, in register map order
  localparam int COUNTER_W = 16;
  localparam int NUM_BLOCK_COUNTERS = 8;
  localparam int COUNT_REFUSED = 0;
  localparam int COUNT_LATE = COUNT_REFUSED + NUM_COLUMNS;
  localparam int COUNT_BLOCK = COUNT_LATE + NUM_COLUMNS;
  localparam int COUNT_CORRECTED = COUNT_BLOCK + NUM_BLOCK_COUNTERS;
  localparam int COUNT_UNCORRECTABLE = COUNT_CORRECTED + NUM_UPSET_SOURCES;
  localparam int NUM_COUNTERS = COUNT_UNCORRECTABLE + NUM_UPSET_SOURCES;
  localparam int COUNTER_INDEX_W = $clog2(NUM_COUNTERS);
  localparam int COUNT_PROTOCOL_ERRORS = COUNT_BLOCK;
  localparam int COUNT_CREDIT_ERRORS = COUNT_BLOCK + 6;
  localparam int COUNT_BUFFER_CORRECTED = COUNT_CORRECTED + UPSET_EVENT_BUFFER;
  localparam int COUNT_BUFFER_UNCORRECTABLE = COUNT_UNCORRECTABLE + UPSET_EVENT_BUFFER;
  localparam int COUNT_QUEUE_CORRECTED = COUNT_CORRECTED + UPSET_TRIGGER_QUEUE;
  localparam int COUNT_STATE_CORRECTED = COUNT_CORRECTED + UPSET_STATE;
  localparam int COUNT_STATE_UNCORRECTABLE = COUNT_UNCORRECTABLE + UPSET_STATE;
  localparam int UPSET_AMOUNT_W = (QUEUE_COUNT_W > STATE_COUNT_W) ? QUEUE_COUNT_W : STATE_COUNT_W;
  localparam int AMOUNT_W = (UPSET_AMOUNT_W > COLUMN_W + 1) ? UPSET_AMOUNT_W : COLUMN_W + 1;

  typedef struct packed {
    logic valid;
    logic [COUNTER_INDEX_W-1:0] index;
  } counter_slot_t;

  function automatic counter_slot_t counter_slot(input logic [APB_ADDR_W-1:0] address);
    counter_slot_t slot;
    logic [3:0] word;
    word = address[5:2];
    slot = '0;
    if (address[1:0] == 2'b00) begin
      unique case (address[APB_ADDR_W-1:6])
        PAGE_REFUSED: begin
          slot.valid = 1'b1;
          slot.index = COUNTER_INDEX_W'(COUNT_REFUSED) + COUNTER_INDEX_W'(word);
        end
        PAGE_LATE: begin
          slot.valid = 1'b1;
          slot.index = COUNTER_INDEX_W'(COUNT_LATE) + COUNTER_INDEX_W'(word);
        end
        PAGE_BLOCK: begin
          slot.valid = (word < 4'(NUM_BLOCK_COUNTERS));
          slot.index = COUNTER_INDEX_W'(COUNT_BLOCK) + COUNTER_INDEX_W'(word);
        end
        PAGE_CORRECTED: begin
          slot.valid = (word < 4'(NUM_UPSET_SOURCES));
          slot.index = COUNTER_INDEX_W'(COUNT_CORRECTED) + COUNTER_INDEX_W'(word);
        end
        PAGE_UNCORRECTABLE: begin
          slot.valid = (word < 4'(NUM_UPSET_SOURCES));
          slot.index = COUNTER_INDEX_W'(COUNT_UNCORRECTABLE) + COUNTER_INDEX_W'(word);
        end
        default: ;
      endcase
    end
    return slot;
  endfunction

  function automatic logic [COUNTER_W-1:0] count_up(input logic [COUNTER_W-1:0] value,
                                                    input logic [AMOUNT_W-1:0] amount);
    logic [COUNTER_W:0] sum;
    sum = {1'b0, value} + (COUNTER_W + 1)'(amount);
    return sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
  endfunction

  logic access;
  logic read_start;
  logic read_held;
  logic read_error_held;
  logic [APB_DATA_W-1:0] read_value_held;
  logic readback_access;
  logic readback_hold;
  logic readback_named;
  logic commit;
  logic access_error;
  logic write_commit;

  logic [APB_ADDR_W-1:0] read_address;
  logic [APB_DATA_W-1:0] read_value;
  logic read_mapped;
  counter_slot_t read_counter;

  logic write_status;
  logic write_latency;
  logic write_window;
  logic write_threshold;
  logic write_scrub_interval;
  logic write_report;
  logic write_quota;
  logic write_allowed;
  logic write_in_range;
  counter_slot_t write_counter;

  logic protocol_error_seen;
  logic credit_error_seen;
  logic [NUM_COUNTERS-1:0] counter_pulse;
  logic [AMOUNT_W-1:0] counter_amount[NUM_COUNTERS];
  logic [COUNTER_W-1:0] counter[NUM_COUNTERS];
  counter_slot_t report_counter;

  // access phase
  assign access = psel && penable;
  assign read_start = access && !pwrite && !read_held;
  assign readback_access = access && pwrite && (paddr == ADDRESS_READBACK);

  // A readback shares the read mux with apb reads, because a write has no use for prdata.
  assign read_address = (pwrite && (paddr == ADDRESS_READBACK)) ? pwdata[APB_ADDR_W-1:0] : paddr;
  assign readback_named = (pwdata[APB_DATA_W-1:APB_ADDR_W] == '0) && read_mapped;

  // Pready is low during reset so that no transfer completes into registers being cleared.
  // A read waits in its first access cycle and completes from registers in the next, because a
  // path from paddr through the decode and the read mux to prdata does not fit the port budget.
  assign readback_hold = readback_access && readback_named && !reply_bus.ready;
  assign pready = rst_n && (pwrite ? !readback_hold : read_held);
  assign commit = access && pready;

  always_comb begin
    if (!pwrite) begin
      access_error = read_error_held;
    end else if (paddr == ADDRESS_READBACK) begin
      access_error = !readback_named;
    end else begin
      access_error = !write_allowed || !write_in_range;
    end
  end

  assign pslverr = commit && access_error;
  assign write_commit = commit && pwrite && !access_error;

  // read mux
  always_comb begin
    read_counter = counter_slot(read_address);
    read_mapped  = 1'b1;
    read_value   = '0;
    if (read_counter.valid) begin
      read_value = APB_DATA_W'(counter[read_counter.index]);
    end else if ((read_address[APB_ADDR_W-1:6] == PAGE_QUOTA) && (read_address[1:0] == 2'b00)) begin
      read_value = APB_DATA_W'(next_config.quota[read_address[5:2]]);
    end else begin
      unique case (read_address)
        ADDRESS_ID: read_value = ID_VALUE;
        ADDRESS_STATUS: begin
          read_value[STATUS_READY] = ready;
          read_value[STATUS_PROTOCOL_ERROR] = protocol_error_seen;
          read_value[STATUS_CREDIT_ERROR] = credit_error_seen;
          read_value[STATUS_QUARANTINED+:NUM_BANKS] = bank_quarantined;
        end
        ADDRESS_LATENCY: read_value = APB_DATA_W'(next_config.latency);
        ADDRESS_WINDOW: read_value = APB_DATA_W'(next_config.window_less_one) + 1'b1;
        ADDRESS_THRESHOLD: read_value = APB_DATA_W'(next_config.threshold);
        ADDRESS_SCRUB_INTERVAL: read_value = APB_DATA_W'(next_config.scrub_interval);
        ADDRESS_READBACK, ADDRESS_REPORT: read_value = '0;
        default: read_mapped = 1'b0;
      endcase
    end
  end

  // read response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_held <= 1'b0;
      read_error_held <= 1'b0;
    end else begin
      read_held <= read_start;
      if (read_start) begin
        read_error_held <= !read_mapped;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_start) begin
      read_value_held <= read_value;
    end
  end

  assign prdata = read_value_held;

  // write decode
  always_comb begin
    write_counter = counter_slot(paddr);
    write_status = (paddr == ADDRESS_STATUS);
    write_latency = (paddr == ADDRESS_LATENCY);
    write_window = (paddr == ADDRESS_WINDOW);
    write_threshold = (paddr == ADDRESS_THRESHOLD);
    write_scrub_interval = (paddr == ADDRESS_SCRUB_INTERVAL);
    write_report = (paddr == ADDRESS_REPORT);
    write_quota = (paddr[APB_ADDR_W-1:6] == PAGE_QUOTA) && (paddr[1:0] == 2'b00);
    write_allowed = write_counter.valid || write_status || write_latency || write_window ||
        write_threshold || write_scrub_interval || write_report || write_quota;

    write_in_range = 1'b1;
    if (write_latency) begin
      write_in_range = (pwdata >= APB_DATA_W'(LATENCY_MIN)) && (pwdata <= APB_DATA_W'(LATENCY_MAX));
    end else if (write_window) begin
      write_in_range = (pwdata >= APB_DATA_W'(1)) && (pwdata <= APB_DATA_W'(WINDOW_MAX));
    end else if (write_threshold) begin
      write_in_range = (pwdata < APB_DATA_W'(1 << THRESHOLD_W));
    end else if (write_scrub_interval) begin
      write_in_range = (pwdata < APB_DATA_W'(1 << SCRUB_INTERVAL_W));
    end else if (write_quota) begin
      write_in_range = (pwdata <= APB_DATA_W'(QUOTA_RESET));
    end
  end

  // configuration shadows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_config.latency <= CROSSING_W'(LATENCY_RESET);
      next_config.window_less_one <= '0;
      next_config.threshold <= THRESHOLD_W'(THRESHOLD_RESET);
      next_config.scrub_interval <= '0;
      for (int column = 0; column < NUM_COLUMNS; column++) begin
        next_config.quota[column] <= QUOTA_W'(QUOTA_RESET);
      end
    end else if (write_commit) begin
      if (write_latency) begin
        next_config.latency <= pwdata[CROSSING_W-1:0];
      end
      if (write_window) begin
        next_config.window_less_one <= WINDOW_W'(pwdata[WINDOW_W:0] - 1'b1);
      end
      if (write_threshold) begin
        next_config.threshold <= pwdata[THRESHOLD_W-1:0];
      end
      if (write_scrub_interval) begin
        next_config.scrub_interval <= pwdata[SCRUB_INTERVAL_W-1:0];
      end
      if (write_quota) begin
        next_config.quota[paddr[5:2]] <= pwdata[QUOTA_W-1:0];
      end
    end
  end

  // applied on the edge that starts phase 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_config.latency <= CROSSING_W'(LATENCY_RESET);
      active_config.window_less_one <= '0;
      active_config.threshold <= THRESHOLD_W'(THRESHOLD_RESET);
      active_config.scrub_interval <= '0;
      for (int column = 0; column < NUM_COLUMNS; column++) begin
        active_config.quota[column] <= QUOTA_W'(QUOTA_RESET);
      end
    end else if (time_bus.phase == PHASE_W'(PHASES - 1)) begin
      active_config <= next_config;
    end
  end

  // status
  // A new error in the cycle of a clearing write stays set, so that no error goes unseen.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      protocol_error_seen <= 1'b0;
      credit_error_seen   <= 1'b0;
    end else begin
      protocol_error_seen <= (|pulses.protocol_errors) ||
          (protocol_error_seen && !(write_commit && write_status && pwdata[STATUS_PROTOCOL_ERROR]));
      credit_error_seen <= (|pulses.credit_error) ||
          (credit_error_seen && !(write_commit && write_status && pwdata[STATUS_CREDIT_ERROR]));
    end
  end

  // counters
  assign counter_pulse = {
    |pulses.state_uncorrectable,
    pulses.queue_uncorrectable,
    |pulses.buffer_uncorrectable,
    pulses.uncorrectable,
    |pulses.state_corrected,
    |pulses.queue_corrected,
    |pulses.buffer_corrected,
    pulses.corrected,
    pulses.pointer_disagree,
    |pulses.credit_error,
    pulses.crossing_lost,
    pulses.run_cap_drop,
    pulses.event_sent,
    pulses.trigger_lost,
    pulses.trigger_accepted,
    |pulses.protocol_errors,
    pulses.late,
    pulses.refused
  };

  // counts above one per cycle
  always_comb begin
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      counter_amount[index] = AMOUNT_W'(counter_pulse[index]);
    end
    counter_amount[COUNT_PROTOCOL_ERRORS] = AMOUNT_W'(pulses.protocol_errors);
    counter_amount[COUNT_CREDIT_ERRORS] = AMOUNT_W'(pulses.credit_error[0]) +
        AMOUNT_W'(pulses.credit_error[1]);
    counter_amount[COUNT_BUFFER_CORRECTED] = AMOUNT_W'(pulses.buffer_corrected);
    counter_amount[COUNT_BUFFER_UNCORRECTABLE] = AMOUNT_W'(pulses.buffer_uncorrectable);
    counter_amount[COUNT_QUEUE_CORRECTED] = AMOUNT_W'(pulses.queue_corrected);
    counter_amount[COUNT_STATE_CORRECTED] = AMOUNT_W'(pulses.state_corrected);
    counter_amount[COUNT_STATE_UNCORRECTABLE] = AMOUNT_W'(pulses.state_uncorrectable);
  end

  // A write clears the counter and drops an event of the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        counter[index] <= '0;
      end
    end else begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        if (write_commit && write_counter.valid && (write_counter.index == COUNTER_INDEX_W'(index)))
        begin
          counter[index] <= '0;
        end else if (counter_amount[index] != '0) begin
          counter[index] <= count_up(counter[index], counter_amount[index]);
        end
      end
    end
  end

  // readback and report
  assign reply_bus.valid = readback_access && readback_named && rst_n;
  assign reply_bus.data  = {pwdata[APB_ADDR_W-1:0], read_value};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_request <= 1'b0;
    end else begin
      report_request <= write_commit && write_report;
    end
  end

  always_comb begin
    report_counter = counter_slot(report_address);
    report_data = '0;
    if (report_counter.valid) begin
      report_data = APB_DATA_W'(counter[report_counter.index]);
    end
  end

endmodule
