module khb_crossing_index
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    khb_timebase_if.client time_bus,
    khb_index_if.index admission_bus,
    khb_index_if.index release_bus,
    khb_index_if.index reader_bus,
    khb_index_if.index scrub_bus,
    output logic clearing,
    output logic corrected,
    output logic uncorrectable
);

  localparam int LIST_CODE_W = LIST_W + secded_check_width(LIST_W);
  localparam int COUNTS_W = $bits(column_counts_t);
  localparam int COUNTS_CODE_W = COUNTS_W + secded_check_width(COUNTS_W);
  localparam int DROP_CODE_W = NUM_COLUMNS + secded_check_width(NUM_COLUMNS);
  localparam int NUM_CODEWORDS = $bits(slot_select_t);
  localparam int ERROR_COUNT_W = $clog2(NUM_CODEWORDS + 1);
  localparam int PENDING_W = 4;

  localparam int NUM_CLIENTS = 4;
  localparam int CLIENT_ADMISSION = 0;
  localparam int CLIENT_RELEASE = 1;
  localparam int CLIENT_READER = 2;
  localparam int CLIENT_SCRUB = 3;
  localparam int CLIENT_W = $clog2(NUM_CLIENTS);

  localparam logic [PHASE_W-1:0] RELEASE_PHASE = PHASE_W'(SETTLE_PHASE);
  localparam logic [PHASE_W-1:0] READER_PHASE = PHASE_W'(SETTLE_PHASE + 1);
  localparam logic [PHASE_W-1:0] CATCH_UP = PHASE_W'(CATCH_UP_PHASE);

  // client ports as arrays
  logic [NUM_CLIENTS-1:0] read_request;
  logic [NUM_CLIENTS-1:0][CROSSING_W-1:0] read_slot;
  logic [NUM_CLIENTS-1:0] read_grant;
  logic [NUM_CLIENTS-1:0] read_valid;
  logic [NUM_CLIENTS-1:0] write_request;
  logic [NUM_CLIENTS-1:0][CROSSING_W-1:0] write_slot;
  slot_select_t [NUM_CLIENTS-1:0] write_select;
  slot_t [NUM_CLIENTS-1:0] write_data;
  slot_t presented_data;
  slot_select_t presented_uncorrectable;
  slot_select_t presented_corrected;

  assign read_request[CLIENT_ADMISSION] = admission_bus.read_request;
  assign read_slot[CLIENT_ADMISSION] = admission_bus.read_slot;
  assign write_request[CLIENT_ADMISSION] = admission_bus.write_request;
  assign write_slot[CLIENT_ADMISSION] = admission_bus.write_slot;
  assign write_select[CLIENT_ADMISSION] = admission_bus.write_select;
  assign write_data[CLIENT_ADMISSION] = admission_bus.write_data;
  assign admission_bus.read_grant = read_grant[CLIENT_ADMISSION];
  assign admission_bus.read_valid = read_valid[CLIENT_ADMISSION];
  assign admission_bus.read_data = presented_data;
  assign admission_bus.read_uncorrectable = presented_uncorrectable;
  assign admission_bus.read_corrected = presented_corrected;

  assign read_request[CLIENT_RELEASE] = release_bus.read_request;
  assign read_slot[CLIENT_RELEASE] = release_bus.read_slot;
  assign write_request[CLIENT_RELEASE] = release_bus.write_request;
  assign write_slot[CLIENT_RELEASE] = release_bus.write_slot;
  assign write_select[CLIENT_RELEASE] = release_bus.write_select;
  assign write_data[CLIENT_RELEASE] = release_bus.write_data;
  assign release_bus.read_grant = read_grant[CLIENT_RELEASE];
  assign release_bus.read_valid = read_valid[CLIENT_RELEASE];
  assign release_bus.read_data = presented_data;
  assign release_bus.read_uncorrectable = presented_uncorrectable;
  assign release_bus.read_corrected = presented_corrected;

  assign read_request[CLIENT_READER] = reader_bus.read_request;
  assign read_slot[CLIENT_READER] = reader_bus.read_slot;
  assign write_request[CLIENT_READER] = reader_bus.write_request;
  assign write_slot[CLIENT_READER] = reader_bus.write_slot;
  assign write_select[CLIENT_READER] = reader_bus.write_select;
  assign write_data[CLIENT_READER] = reader_bus.write_data;
  assign reader_bus.read_grant = read_grant[CLIENT_READER];
  assign reader_bus.read_valid = read_valid[CLIENT_READER];
  assign reader_bus.read_data = presented_data;
  assign reader_bus.read_uncorrectable = presented_uncorrectable;
  assign reader_bus.read_corrected = presented_corrected;

  assign read_request[CLIENT_SCRUB] = scrub_bus.read_request;
  assign read_slot[CLIENT_SCRUB] = scrub_bus.read_slot;
  assign write_request[CLIENT_SCRUB] = scrub_bus.write_request;
  assign write_slot[CLIENT_SCRUB] = scrub_bus.write_slot;
  assign write_select[CLIENT_SCRUB] = scrub_bus.write_select;
  assign write_data[CLIENT_SCRUB] = scrub_bus.write_data;
  assign scrub_bus.read_grant = read_grant[CLIENT_SCRUB];
  assign scrub_bus.read_valid = read_valid[CLIENT_SCRUB];
  assign scrub_bus.read_data = presented_data;
  assign scrub_bus.read_uncorrectable = presented_uncorrectable;
  assign scrub_bus.read_corrected = presented_corrected;

  // crossing frame
  logic [PHASE_W-1:0] frame_phase;
  logic admission_frame;
  logic reader_frame;
  logic reader_catch_up;

  assign frame_phase = time_bus.phase;
  assign admission_frame = frame_phase != RELEASE_PHASE && frame_phase != READER_PHASE;
  assign reader_frame = frame_phase == READER_PHASE;

  // A reader whose waiting slot read is two or more crossings behind the trigger pointer has
  // fallen behind the crossings that close, so admission gives it the catch-up phase and takes no
  // record in it. A read for the crossing that closed last waits for the reader's own phase.
  assign reader_catch_up = !clearing && frame_phase == CATCH_UP && read_request[CLIENT_READER] &&
      CROSSING_W'(time_bus.trigger_ptr - read_slot[CLIENT_READER]) >=
      CROSSING_W'(CATCH_UP_DISTANCE);
  assign admission_bus.read_yield = reader_catch_up;
  assign release_bus.read_yield = 1'b0;
  assign reader_bus.read_yield = 1'b0;
  assign scrub_bus.read_yield = 1'b0;

  // an idle owner passes its cycle to release, reader and scrubber in turn
  always_comb begin
    read_grant = '0;
    if (!clearing) begin
      if (reader_catch_up) begin
        read_grant[CLIENT_READER] = 1'b1;
      end else if (admission_frame && read_request[CLIENT_ADMISSION]) begin
        read_grant[CLIENT_ADMISSION] = 1'b1;
      end else if (reader_frame && read_request[CLIENT_READER]) begin
        read_grant[CLIENT_READER] = 1'b1;
      end else if (read_request[CLIENT_RELEASE]) begin
        read_grant[CLIENT_RELEASE] = 1'b1;
      end else if (read_request[CLIENT_READER]) begin
        read_grant[CLIENT_READER] = 1'b1;
      end else if (read_request[CLIENT_SCRUB]) begin
        read_grant[CLIENT_SCRUB] = 1'b1;
      end
    end
  end

  logic granted;
  logic [CLIENT_W-1:0] granted_client;
  logic [CROSSING_W-1:0] granted_slot;

  always_comb begin
    granted_client = '0;
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      if (read_grant[client]) begin
        granted_client = CLIENT_W'(client);
      end
    end
  end

  assign granted = |read_grant;
  assign granted_slot = read_slot[granted_client];

  // read pipeline
  logic stage1_valid;
  logic [CLIENT_W-1:0] stage1_client;
  logic [CROSSING_W-1:0] stage1_slot;
  logic stage2_valid;
  logic [CLIENT_W-1:0] stage2_client;
  logic [CROSSING_W-1:0] stage2_slot;
  slot_t stage2_data;
  slot_select_t stage2_uncorrectable;
  slot_select_t stage2_corrected;
  logic stage3_valid;
  logic [CLIENT_W-1:0] stage3_client;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid  <= 1'b0;
      stage2_valid  <= 1'b0;
      stage3_valid  <= 1'b0;
      stage1_client <= '0;
      stage2_client <= '0;
      stage3_client <= '0;
    end else begin
      stage1_valid  <= granted;
      stage2_valid  <= stage1_valid;
      stage3_valid  <= stage2_valid;
      stage1_client <= granted_client;
      stage2_client <= stage1_client;
      stage3_client <= stage2_client;
    end
  end

  always_ff @(posedge clk) begin
    stage1_slot <= granted_slot;
    stage2_slot <= stage1_slot;
  end

  // write port, owned by the client granted three cycles ago
  logic write_valid;
  logic [CROSSING_W-1:0] write_slot_now;
  slot_select_t write_select_now;
  slot_t write_data_now;

  assign write_valid = stage3_valid && write_request[stage3_client];
  assign write_slot_now = write_slot[stage3_client];
  assign write_select_now = write_valid ? write_select[stage3_client] : '0;
  assign write_data_now = write_data[stage3_client];

  // write of the previous cycle, which the ram read of that cycle skipped or missed
  slot_select_t last_select;
  logic [CROSSING_W-1:0] last_slot;
  slot_t last_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_select <= '0;
    end else begin
      last_select <= write_select_now;
    end
  end

  always_ff @(posedge clk) begin
    last_slot <= write_slot_now;
    last_data <= write_data_now;
  end

  // clear after reset
  logic [CROSSING_W-1:0] clear_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing   <= 1'b1;
      clear_slot <= '0;
    end else if (clearing) begin
      clear_slot <= clear_slot + 1'b1;
      if (clear_slot == CROSSING_W'(NUM_SLOTS - 1)) begin
        clearing <= 1'b0;
      end
    end
  end

  logic store_valid;
  logic [CROSSING_W-1:0] store_slot;
  slot_select_t store_select;
  slot_t store_data;

  assign store_valid  = clearing || write_valid;
  assign store_slot   = clearing ? clear_slot : write_slot_now;
  assign store_select = clearing ? '1 : write_select_now;
  assign store_data   = clearing ? '0 : write_data_now;

  // The macros leave a read of the word being written undefined, so that read is skipped and
  // the word is taken from last_data in the next cycle instead. Every client's slot is compared
  // ahead of the grant, which keeps the compare off the slot multiplexer.
  logic [NUM_CLIENTS-1:0] client_meets_store;
  logic store_meets_read;
  slot_select_t read_select;

  always_comb begin
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      client_meets_store[client] = store_valid && read_slot[client] == store_slot;
    end
  end

  assign store_meets_read = |(read_grant & client_meets_store);
  assign read_select = granted ? ~(store_meets_read ? store_select : '0) : '0;

  // memories
  slot_t stored_data;
  slot_select_t stored_corrected;
  slot_select_t stored_uncorrectable;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_list
    logic [LIST_CODE_W-1:0] encoded;
    logic [LIST_CODE_W-1:0] read_word;

    khb_secded_encode #(
        .DATA_W(LIST_W)
    ) u_encode (
        .data(store_data.list[bank]),
        .codeword(encoded)
    );

    khb_ram_1r1w #(
        .DEPTH(NUM_SLOTS),
        .WIDTH(LIST_CODE_W)
    ) u_list_ram (
        .clk(clk),
        .rst_n(rst_n),
        .read_enable(read_select.list[bank]),
        .read_address(granted_slot),
        .read_data(read_word),
        .write_enable(store_valid && store_select.list[bank]),
        .write_address(store_slot),
        .write_data(encoded)
    );

    khb_secded_decode #(
        .DATA_W(LIST_W)
    ) u_decode (
        .codeword(read_word),
        .data(stored_data.list[bank]),
        .corrected(stored_corrected.list[bank]),
        .uncorrectable(stored_uncorrectable.list[bank])
    );
  end

  logic [COUNTS_CODE_W-1:0] count_encoded;
  logic [COUNTS_CODE_W-1:0] count_word;

  khb_secded_encode #(
      .DATA_W(COUNTS_W)
  ) u_count_encode (
      .data(store_data.column_count),
      .codeword(count_encoded)
  );

  khb_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(COUNTS_CODE_W)
  ) u_count_ram (
      .clk(clk),
      .rst_n(rst_n),
      .read_enable(read_select.column_count),
      .read_address(granted_slot),
      .read_data(count_word),
      .write_enable(store_valid && store_select.column_count),
      .write_address(store_slot),
      .write_data(count_encoded)
  );

  khb_secded_decode #(
      .DATA_W(COUNTS_W)
  ) u_count_decode (
      .codeword(count_word),
      .data(stored_data.column_count),
      .corrected(stored_corrected.column_count),
      .uncorrectable(stored_uncorrectable.column_count)
  );

  logic [DROP_CODE_W-1:0] drop_encoded;
  logic [DROP_CODE_W-1:0] drop_word;

  khb_secded_encode #(
      .DATA_W(NUM_COLUMNS)
  ) u_drop_encode (
      .data(store_data.drop_mask),
      .codeword(drop_encoded)
  );

  khb_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(DROP_CODE_W)
  ) u_drop_ram (
      .clk(clk),
      .rst_n(rst_n),
      .read_enable(read_select.drop_mask),
      .read_address(granted_slot),
      .read_data(drop_word),
      .write_enable(store_valid && store_select.drop_mask),
      .write_address(store_slot),
      .write_data(drop_encoded)
  );

  khb_secded_decode #(
      .DATA_W(NUM_COLUMNS)
  ) u_drop_decode (
      .codeword(drop_word),
      .data(stored_data.drop_mask),
      .corrected(stored_corrected.drop_mask),
      .uncorrectable(stored_uncorrectable.drop_mask)
  );

  // forwarding
  function automatic slot_t merge_write(input slot_t old_data, input slot_t new_data,
                                        input slot_select_t select);
    slot_t merged;
    merged = old_data;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (select.list[bank]) begin
        merged.list[bank] = new_data.list[bank];
      end
    end
    if (select.column_count) begin
      merged.column_count = new_data.column_count;
    end
    if (select.drop_mask) begin
      merged.drop_mask = new_data.drop_mask;
    end
    return merged;
  endfunction

  slot_select_t last_hit;
  slot_select_t now_hit1;
  slot_select_t now_hit2;
  slot_t forwarded1;
  slot_select_t forwarded1_uncorrectable;
  slot_select_t forwarded1_corrected;

  assign last_hit = (last_slot == stage1_slot) ? last_select : '0;
  assign now_hit1 = (write_slot_now == stage1_slot) ? write_select_now : '0;
  assign now_hit2 = (write_slot_now == stage2_slot) ? write_select_now : '0;

  always_comb begin
    forwarded1 = merge_write(stored_data, last_data, last_hit);
    forwarded1 = merge_write(forwarded1, write_data_now, now_hit1);
    forwarded1_uncorrectable = stored_uncorrectable & ~last_hit & ~now_hit1;
    forwarded1_corrected = stored_corrected & ~last_hit & ~now_hit1;
  end

  always_ff @(posedge clk) begin
    stage2_data <= forwarded1;
    stage2_uncorrectable <= forwarded1_uncorrectable;
    stage2_corrected <= forwarded1_corrected;
  end

  // a write in the cycle the data is presented is forwarded as well
  assign presented_data = merge_write(stage2_data, write_data_now, now_hit2);
  assign presented_uncorrectable = stage2_uncorrectable & ~now_hit2;
  assign presented_corrected = stage2_corrected & ~now_hit2;

  always_comb begin
    read_valid = '0;
    read_valid[stage2_client] = stage2_valid;
  end

  // error pulses, one per codeword read
  logic [ERROR_COUNT_W-1:0] new_corrected;
  logic [ERROR_COUNT_W-1:0] new_uncorrectable;
  logic [PENDING_W-1:0] corrected_pending;
  logic [PENDING_W-1:0] uncorrectable_pending;
  logic [PENDING_W:0] corrected_total;
  logic [PENDING_W:0] uncorrectable_total;

  // words overwritten in the read cycle were never seen, so they do not count
  always_comb begin
    new_corrected = '0;
    new_uncorrectable = '0;
    if (stage1_valid) begin
      new_corrected = ERROR_COUNT_W'($countones(stored_corrected & ~last_hit));
      new_uncorrectable = ERROR_COUNT_W'($countones(stored_uncorrectable & ~last_hit));
    end
  end

  assign corrected_total = corrected_pending + (PENDING_W + 1)'(new_corrected);
  assign uncorrectable_total = uncorrectable_pending + (PENDING_W + 1)'(new_uncorrectable);

  // the backlog saturates, and only several upsets in one slot can fill it
  function automatic logic [PENDING_W-1:0] drain(input logic [PENDING_W:0] total);
    logic [PENDING_W:0] left;
    left = (total == '0) ? total : total - 1'b1;
    return left[PENDING_W] ? '1 : left[PENDING_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corrected_pending <= '0;
      uncorrectable_pending <= '0;
      corrected <= 1'b0;
      uncorrectable <= 1'b0;
    end else begin
      corrected_pending <= drain(corrected_total);
      uncorrectable_pending <= drain(uncorrectable_total);
      corrected <= corrected_total != '0;
      uncorrectable <= uncorrectable_total != '0;
    end
  end

endmodule
