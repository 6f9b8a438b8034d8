module khb_crossing_reader
  import khb_pkg::*;
#(
    localparam int RUN_POINTER_W = RUN_INDEX_W + 1,
    localparam int BUFFER_POINTER_W = EVENT_INDEX_W + 1,
    localparam int EVENT_DATA_W = 1 + COLUMN_W + RECORD_W,
    localparam int EVENT_CODE_W = EVENT_DATA_W + secded_check_width(EVENT_DATA_W),
    localparam int RUN_DATA_W = EVENT_COUNT_W + NUM_COLUMNS + 1,
    localparam int RUN_CODE_W = RUN_DATA_W + secded_check_width(RUN_DATA_W),
    localparam int CAP_CODE_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [CROSSING_W-1:0] write_ptr,
    input logic [CROSSING_W-1:0] expiry_ptr,
    input logic [CROSSING_W-1:0] closed_limit,

    // run table
    input logic [RUN_POINTER_W-1:0] run_head,
    input logic [RUN_INDEX_W-1:0] copy_index,
    output logic [RUN_POINTER_W-1:0] fetch_run,
    input logic [CROSSING_W-1:0] fetch_crossing,
    input logic [CAP_CODE_W-1:0] fetch_cap_code,
    output logic [RUN_INDEX_W-1:0] stage_index,
    input logic [CROSSING_W-1:0] stage_crossing,
    input logic [CAP_CODE_W-1:0] stage_cap_code,
    output logic run_done,
    output logic [BUFFER_POINTER_W-1:0] run_start,
    output logic [BUFFER_POINTER_W-1:0] next_run_start,
    input logic [BUFFER_POINTER_W-1:0] buffer_tail,
    output logic [BUFFER_POINTER_W-1:0] buffer_head,

    // crossing index
    output logic index_read_request,
    output logic [CROSSING_W-1:0] index_read_slot,
    input logic index_read_grant,
    input logic index_read_valid,
    input slot_t index_read_data,
    input slot_select_t index_read_uncorrectable,

    // bank walks
    output logic [NUM_BANKS-1:0] bank_read_valid,
    output logic [NUM_BANKS-1:0][ENTRY_W-1:0] bank_read_entry,
    input logic [NUM_BANKS-1:0] bank_read_ready,
    input record_t [NUM_BANKS-1:0] bank_response_record,
    input logic [NUM_BANKS-1:0] bank_response_record_error,
    input link_t [NUM_BANKS-1:0] bank_response_link,
    input logic [NUM_BANKS-1:0] bank_response_link_error,
    output logic [NUM_BANKS-1:0] bank_reader_quarantine,

    // event buffer and run descriptor writes
    output logic buffer_write,
    output logic [EVENT_INDEX_W-1:0] buffer_write_address,
    output logic [EVENT_CODE_W-1:0] buffer_write_codeword,
    output logic run_write,
    output logic [RUN_INDEX_W-1:0] run_write_address,
    output logic [RUN_CODE_W-1:0] run_write_codeword,

    // return of a held crossing
    input logic finish_held,
    output logic held_valid,
    input logic held_ready,
    output list_t [NUM_BANKS-1:0] held_list,
    output logic [NUM_BANKS-1:0] held_list_bad,
    output column_counts_t held_counts,
    output logic held_counts_bad,

    output logic run_cap_drop,
    output logic store_corrected,
    output logic store_uncorrectable
);

  localparam int COPY_COUNT_W = SLOT_COUNT_W + 1;
  localparam int CAP_W = EVENT_COUNT_W;
  localparam int LIST_DATA_W = LIST_W + 1;
  localparam int LIST_CODE_W = LIST_DATA_W + secded_check_width(LIST_DATA_W);
  localparam int COUNT_DATA_W = $bits(column_counts_t) + 1;
  localparam int COUNT_CODE_W = COUNT_DATA_W + secded_check_width(COUNT_DATA_W);
  localparam int DROP_DATA_W = NUM_COLUMNS + 1;
  localparam int DROP_CODE_W = DROP_DATA_W + secded_check_width(DROP_DATA_W);
  localparam int STORE_W = DROP_CODE_W + COUNT_CODE_W + NUM_BANKS * LIST_CODE_W;

  typedef struct packed {
    logic valid;
    logic [BANK_W-1:0] bank;
    logic keep;
    logic parity;
  } read_tag_t;

  typedef struct packed {
    list_t [NUM_BANKS-1:0] lists;
    logic [NUM_BANKS-1:0] list_bad;
    column_counts_t counts;
    logic counts_bad;
    logic [NUM_COLUMNS-1:0] drop_mask;
    logic drop_bad;
  } run_info_t;

  // slot fetch
  logic fetch_waiting;
  logic fetch_known;
  logic [CROSSING_W-1:0] fetch_slot;
  logic [CAP_CODE_W-1:0] fetch_slot_cap_code;
  logic [CROSSING_W-1:0] fetch_offset;
  logic [CROSSING_W-1:0] closed_offset;
  logic fetch_granted;
  logic [CROSSING_W-1:0] request_crossing;
  logic [CAP_CODE_W-1:0] request_cap_code;
  logic slot_arrives;

  // The run table lookup is registered to keep its 128-way mux out of the index grant path.
  // A run becomes known one cycle after it was created or the previous one was fetched.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_known <= 1'b0;
    end else begin
      fetch_known <= fetch_run != run_head && !fetch_granted;
    end
  end

  always_ff @(posedge clk) begin
    fetch_slot <= fetch_crossing;
    fetch_slot_cap_code <= fetch_cap_code;
  end

  assign fetch_offset = crossing_offset(fetch_slot, expiry_ptr);
  assign closed_offset = crossing_offset(closed_limit, expiry_ptr);
  assign index_read_request = fetch_known && !fetch_waiting && fetch_offset <= closed_offset;
  assign index_read_slot = fetch_slot;
  assign fetch_granted = index_read_request && index_read_grant;
  assign slot_arrives = fetch_waiting && index_read_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_run <= '0;
      fetch_waiting <= 1'b0;
    end else begin
      if (fetch_granted) begin
        fetch_run <= fetch_run + 1'b1;
      end
      if (fetch_granted) begin
        fetch_waiting <= 1'b1;
      end else if (index_read_valid) begin
        fetch_waiting <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_granted) begin
      request_crossing <= fetch_slot;
      request_cap_code <= fetch_slot_cap_code;
    end
  end

  // slot store, one kept word per run
  logic [NUM_BANKS-1:0][LIST_CODE_W-1:0] list_code;
  logic [COUNT_CODE_W-1:0] count_code;
  logic [DROP_CODE_W-1:0] drop_code;
  logic [STORE_W-1:0] store_write_word;
  logic [STORE_W-1:0] store_read_word;
  logic [RUN_INDEX_W-1:0] request_index;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_list_encode
    khb_secded_encode #(
        .DATA_W(LIST_DATA_W)
    ) u_encode (
        .data({index_read_uncorrectable.list[bank], index_read_data.list[bank]}),
        .codeword(list_code[bank])
    );
  end

  khb_secded_encode #(
      .DATA_W(COUNT_DATA_W)
  ) u_count_encode (
      .data({index_read_uncorrectable.column_count, index_read_data.column_count}),
      .codeword(count_code)
  );

  khb_secded_encode #(
      .DATA_W(DROP_DATA_W)
  ) u_drop_encode (
      .data({index_read_uncorrectable.drop_mask, index_read_data.drop_mask}),
      .codeword(drop_code)
  );

  assign store_write_word = {drop_code, count_code, list_code};
  assign request_index = RUN_INDEX_W'(fetch_run - 1'b1);

  // Runs in [stage_run, fetch_run) wait in the store, apart from the one whose read is in
  // flight. A word is read only once it has been written, so the two ports never meet.
  logic [RUN_POINTER_W-1:0] stage_run;
  logic stored;
  logic store_read;
  logic store_pending;
  logic slot_valid;
  logic slot_load;
  logic stage_free;
  logic bypass;
  logic [CROSSING_W-1:0] store_crossing;
  logic [CAP_CODE_W-1:0] store_cap_code;

  assign stored = RUN_POINTER_W'(fetch_run - stage_run) > RUN_POINTER_W'(fetch_waiting);
  assign stage_free = !slot_valid || slot_load;
  assign store_read = stored && !store_pending && stage_free;
  assign bypass = slot_arrives && !store_pending && stage_free &&
      stage_run == RUN_POINTER_W'(fetch_run - 1'b1);
  assign stage_index = stage_run[RUN_INDEX_W-1:0];

  khb_ram_1r1w #(
      .DEPTH(NUM_RUNS),
      .WIDTH(STORE_W)
  ) u_slot_ram (
      .clk(clk),
      .rst_n(rst_n),
      .read_enable(store_read),
      .read_address(stage_index),
      .read_data(store_read_word),
      .write_enable(slot_arrives),
      .write_address(request_index),
      .write_data(store_write_word)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_run <= '0;
      store_pending <= 1'b0;
    end else begin
      if (store_read || bypass) begin
        stage_run <= stage_run + 1'b1;
      end
      store_pending <= store_read;
    end
  end

  always_ff @(posedge clk) begin
    if (store_read) begin
      store_crossing <= stage_crossing;
      store_cap_code <= stage_cap_code;
    end
  end

  // kept word decode
  slot_t kept_data;
  slot_select_t kept_flag;
  slot_select_t kept_corrected;
  slot_select_t kept_uncorrectable;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_list_decode
    khb_secded_decode #(
        .DATA_W(LIST_DATA_W)
    ) u_decode (
        .codeword(store_read_word[bank*LIST_CODE_W+:LIST_CODE_W]),
        .data({kept_flag.list[bank], kept_data.list[bank]}),
        .corrected(kept_corrected.list[bank]),
        .uncorrectable(kept_uncorrectable.list[bank])
    );
  end

  khb_secded_decode #(
      .DATA_W(COUNT_DATA_W)
  ) u_count_decode (
      .codeword(store_read_word[NUM_BANKS*LIST_CODE_W+:COUNT_CODE_W]),
      .data({kept_flag.column_count, kept_data.column_count}),
      .corrected(kept_corrected.column_count),
      .uncorrectable(kept_uncorrectable.column_count)
  );

  khb_secded_decode #(
      .DATA_W(DROP_DATA_W)
  ) u_drop_decode (
      .codeword(store_read_word[STORE_W-1-:DROP_CODE_W]),
      .data({kept_flag.drop_mask, kept_data.drop_mask}),
      .corrected(kept_corrected.drop_mask),
      .uncorrectable(kept_uncorrectable.drop_mask)
  );

  // staged slot of the next run to walk
  logic [CROSSING_W-1:0] slot_crossing;
  logic [CAP_CODE_W-1:0] slot_cap_code;
  slot_t slot_data;
  slot_select_t slot_uncorrectable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= 1'b0;
    end else if (store_pending || bypass) begin
      slot_valid <= 1'b1;
    end else if (slot_load) begin
      slot_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (store_pending) begin
      slot_crossing <= store_crossing;
      slot_cap_code <= store_cap_code;
      slot_data <= kept_data;
      slot_uncorrectable <= kept_flag | kept_uncorrectable;
    end else if (bypass) begin
      slot_crossing <= request_crossing;
      slot_cap_code <= request_cap_code;
      slot_data <= index_read_data;
      slot_uncorrectable <= index_read_uncorrectable;
    end
  end

  // walk state of the issuing run
  logic issue_valid;
  logic issue_parity;
  logic [CROSSING_W-1:0] issue_crossing;
  logic [CAP_W-1:0] issue_cap;
  logic [CAP_W-1:0] issue_count;
  logic [NUM_BANKS-1:0][ENTRY_W-1:0] issue_next;
  logic [NUM_BANKS-1:0][LIST_COUNT_W-1:0] issue_remaining;
  run_info_t issue_info;
  logic issue_idle;
  logic issue_retire;
  logic [NUM_BANKS-1:0] bank_inflight;

  // run waiting for its last responses
  logic drain_valid;
  logic drain_parity;
  run_info_t drain_info;
  logic drain_finish;

  // reads in flight, two cycles to the response
  read_tag_t pipe1;
  read_tag_t pipe2;

  // A held run ends only once the previous held return has been taken. While a return is
  // offered, the next run issues nothing during any drain, because a hold taken in the last
  // cycle of that drain makes it wait, and the responses of the next run would then land in
  // its results.
  logic issue_paused;

  assign issue_paused = drain_valid && held_valid;
  assign issue_idle = issue_remaining == '0;
  assign issue_retire = issue_valid && issue_idle && (!drain_valid || drain_finish);
  assign slot_load = slot_valid && (!issue_valid || issue_retire);
  assign drain_finish = drain_valid && !(finish_held && held_valid) &&
      !(pipe1.valid && pipe1.parity == drain_parity) &&
      !(pipe2.valid && pipe2.parity == drain_parity);

  // issue one bank read per cycle
  logic [NUM_BANKS-1:0] link_back;
  logic [NUM_BANKS-1:0] eligible;
  logic [NUM_BANKS-1:0] bank_grant;
  logic [BANK_W-1:0] grant_index;
  logic grant_any;
  logic keep;
  logic [BUFFER_POINTER_W-1:0] buffer_used;
  logic [1:0] keep_inflight;
  logic space_ok;
  logic issue;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      eligible[bank] = issue_valid && !issue_paused && issue_remaining[bank] != '0 &&
          (!bank_inflight[bank] || link_back[bank]) && bank_read_ready[bank];
    end
  end

  khb_rr_arbiter #(
      .N(NUM_BANKS)
  ) u_bank_arbiter (
      .clk(clk),
      .rst_n(rst_n),
      .request(eligible),
      .advance(issue),
      .grant(bank_grant),
      .grant_index(grant_index),
      .any(grant_any)
  );

  assign keep = issue_count < issue_cap;
  assign buffer_used = buffer_head - buffer_tail;
  assign keep_inflight = 2'(pipe1.valid && pipe1.keep) + 2'(pipe2.valid && pipe2.keep);
  assign space_ok = buffer_used + BUFFER_POINTER_W'(keep_inflight) <
      BUFFER_POINTER_W'(EVENT_BUFFER_DEPTH);
  assign issue = grant_any && (!keep || space_ok);

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_read_valid[bank] = issue && bank_grant[bank];
    end
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_read_entry[bank] = link_back[bank] ? bank_response_link[bank].next : issue_next[bank];
    end
  end

  // response of the read issued two cycles ago
  record_t response_record;
  link_t response_link;
  logic response_record_error;
  logic response_link_error;
  logic response_mine;
  logic response_written;
  logic response_capped;

  assign response_record = bank_response_record[pipe2.bank];
  assign response_link = bank_response_link[pipe2.bank];
  assign response_record_error = bank_response_record_error[pipe2.bank];
  assign response_link_error = bank_response_link_error[pipe2.bank];
  assign response_mine = pipe2.valid && issue_valid && pipe2.parity == issue_parity;
  assign response_written = pipe2.valid && pipe2.keep && !response_link_error;
  assign response_capped = pipe2.valid && !pipe2.keep && !response_link_error;

  // A bank whose response arrives now can be read again in this cycle, from the link word
  // that its stage two holds, so a walk on one bank takes two cycles a record.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      link_back[bank] = response_mine && !response_link_error && pipe2.bank == BANK_W'(bank);
    end
  end

  logic [CAP_W-1:0] slot_cap;

  assign slot_cap = CAP_W'(EVENT_BUFFER_DEPTH) >> slot_cap_code;

  run_info_t slot_info;

  assign slot_info = '{
          lists: slot_data.list,
          list_bad: slot_uncorrectable.list,
          counts: slot_data.column_count,
          counts_bad: slot_uncorrectable.column_count,
          drop_mask: slot_data.drop_mask,
          drop_bad: slot_uncorrectable.drop_mask
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
      issue_parity <= 1'b0;
      issue_remaining <= '0;
      issue_count <= '0;
      bank_inflight <= '0;
      pipe1 <= '0;
      pipe2 <= '0;
      drain_valid <= 1'b0;
      drain_parity <= 1'b0;
    end else begin
      pipe1 <= '{valid: issue, bank: grant_index, keep: keep, parity: issue_parity};
      pipe2 <= pipe1;

      // walk bookkeeping
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bank_read_valid[bank]) begin
          bank_inflight[bank]   <= 1'b1;
          issue_remaining[bank] <= issue_remaining[bank] - 1'b1;
        end else if (pipe2.valid && pipe2.bank == BANK_W'(bank)) begin
          bank_inflight[bank] <= 1'b0;
          if (response_mine && response_link_error) begin
            issue_remaining[bank] <= '0;
          end
        end
      end
      if (issue && keep) begin
        issue_count <= issue_count + 1'b1;
      end

      // runs move on
      if (issue_retire) begin
        drain_valid  <= 1'b1;
        drain_parity <= issue_parity;
      end else if (drain_finish) begin
        drain_valid <= 1'b0;
      end
      if (slot_load) begin
        issue_valid  <= 1'b1;
        issue_parity <= !issue_parity;
        issue_count  <= '0;
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          issue_remaining[bank] <= slot_uncorrectable.list[bank] ? '0 : slot_data.list[bank].count;
        end
      end else if (issue_retire) begin
        issue_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (slot_load) begin
        issue_next[bank] <= slot_data.list[bank].head;
      end else if (link_back[bank]) begin
        issue_next[bank] <= response_link.next;
      end
    end
    if (slot_load) begin
      issue_crossing <= slot_crossing;
      issue_cap <= slot_cap;
      issue_info <= slot_info;
    end
    if (issue_retire) begin
      drain_info <= issue_info;
    end
  end

  // results of the oldest run with responses outstanding
  logic [EVENT_COUNT_W-1:0] copied_length;
  logic [NUM_COLUMNS-1:0][COPY_COUNT_W-1:0] copied_count;
  logic [NUM_COLUMNS-1:0] capped_mask;
  logic copy_error;
  logic walk_broken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copied_length <= '0;
      copied_count <= '0;
      capped_mask <= '0;
      copy_error <= 1'b0;
      walk_broken <= 1'b0;
    end else begin
      if (drain_finish) begin
        copied_length <= '0;
        copied_count <= '0;
        capped_mask <= '0;
        copy_error <= 1'b0;
        walk_broken <= 1'b0;
      end
      if (response_written) begin
        copied_length <= (drain_finish ? '0 : copied_length) + 1'b1;
        copied_count[response_link.column] <= (drain_finish ? '0 :
            copied_count[response_link.column]) + 1'b1;
        if (response_record_error) begin
          copy_error <= 1'b1;
        end
      end
      if (response_capped) begin
        capped_mask[response_link.column] <= 1'b1;
      end
      if (pipe2.valid && response_link_error) begin
        copy_error  <= 1'b1;
        walk_broken <= 1'b1;
      end
    end
  end

  // event buffer write
  logic [EVENT_DATA_W-1:0] buffer_data;

  assign buffer_write = response_written;
  assign buffer_write_address = buffer_head[EVENT_INDEX_W-1:0];
  assign buffer_data = {response_record_error, response_link.column, response_record};

  khb_secded_encode #(
      .DATA_W(EVENT_DATA_W)
  ) u_buffer_encode (
      .data(buffer_data),
      .codeword(buffer_write_codeword)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_head <= '0;
    end else if (response_written) begin
      buffer_head <= buffer_head + 1'b1;
    end
  end

  // run result
  logic [NUM_COLUMNS-1:0] short_mask;
  logic [NUM_COLUMNS-1:0] truncated;
  logic run_error;
  logic incomplete;
  logic [RUN_DATA_W-1:0] run_data;

  always_comb begin
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      short_mask[column] = copied_count[column] < COPY_COUNT_W'(drain_info.counts[column]);
    end
  end

  assign incomplete = (|drain_info.list_bad) || walk_broken;
  assign run_error = copy_error || (|drain_info.list_bad) || drain_info.counts_bad ||
      drain_info.drop_bad;

  // Without trusted column counts the uncopied columns are unknown, so every column is
  // flagged once a walk was cut short.
  always_comb begin
    truncated = drain_info.drop_bad ? '1 : drain_info.drop_mask;
    if (drain_info.counts_bad) begin
      truncated |= incomplete ? '1 : capped_mask;
    end else begin
      truncated |= short_mask;
    end
  end

  assign run_data = {copied_length, truncated, run_error};

  khb_secded_encode #(
      .DATA_W(RUN_DATA_W)
  ) u_run_encode (
      .data(run_data),
      .codeword(run_write_codeword)
  );

  assign run_done = drain_finish;
  assign run_write = drain_finish;
  assign run_write_address = copy_index;
  assign run_start = next_run_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_run_start <= '0;
    end else if (drain_finish) begin
      next_run_start <= next_run_start + BUFFER_POINTER_W'(copied_length);
    end
  end

  // held return
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else if (drain_finish && finish_held) begin
      held_valid <= 1'b1;
    end else if (held_ready) begin
      held_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_finish && finish_held) begin
      held_list <= drain_info.lists;
      held_list_bad <= drain_info.list_bad;
      held_counts <= drain_info.counts;
      held_counts_bad <= drain_info.counts_bad;
    end
  end

  // pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_reader_quarantine <= '0;
      run_cap_drop <= 1'b0;
      store_corrected <= 1'b0;
      store_uncorrectable <= 1'b0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bank_reader_quarantine[bank] <= (slot_load && slot_uncorrectable.list[bank]) ||
            (pipe2.valid && pipe2.bank == BANK_W'(bank) && response_link_error);
      end
      run_cap_drop <= response_capped;
      store_corrected <= store_pending && (|kept_corrected) && !(|kept_uncorrectable);
      store_uncorrectable <= store_pending && (|kept_uncorrectable);
    end
  end

endmodule
