module khb_bank
  import khb_pkg::*;
#(
    parameter int DEPTH = BANK_DEPTH
) (
    input logic clk,
    input logic rst_n,
    khb_bank_if.bank bank_bus,
    output logic data_corrected,
    output logic data_uncorrectable,
    output logic link_corrected,
    output logic link_uncorrectable,
    output logic [BANK_STATE_COUNT_W-1:0] state_corrected,
    output logic [BANK_STATE_COUNT_W-1:0] state_uncorrectable
);

  localparam int DATA_CODE_W = RECORD_W + secded_check_width(RECORD_W);
  localparam int LINK_CODE_W = LINK_W + secded_check_width(LINK_W);
  localparam int FREE_COUNT_W = $clog2(BANK_DEPTH + 1);
  localparam int PREFETCH_DEPTH = 2;
  localparam int PREFETCH_FILL_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int APPEND_DEPTH = 2;
  localparam int ADDRESS_W = $clog2(DEPTH);
  localparam logic [ENTRY_W-1:0] LAST_ENTRY = ENTRY_W'(DEPTH - 1);

  // client requests
  logic append_valid;
  record_t append_record;
  link_t append_link;
  logic read_valid;
  logic [ENTRY_W-1:0] read_entry;
  logic splice_valid;
  list_t splice_list;
  logic scrub_data_valid;
  logic [ENTRY_W-1:0] scrub_data_entry;
  logic scrub_link_valid;
  logic [ENTRY_W-1:0] scrub_link_entry;
  logic quarantine_request;
  logic rebuild_request;

  assign append_valid = bank_bus.append_valid;
  assign append_record = bank_bus.append_record;
  assign append_link = bank_bus.append_link;
  assign read_valid = bank_bus.read_valid;
  assign read_entry = bank_bus.read_entry;
  assign splice_valid = bank_bus.splice_valid;
  assign splice_list = bank_bus.splice_list;
  assign scrub_data_valid = bank_bus.scrub_data_valid;
  assign scrub_data_entry = bank_bus.scrub_data_entry;
  assign scrub_link_valid = bank_bus.scrub_link_valid;
  assign scrub_link_entry = bank_bus.scrub_link_entry;
  assign quarantine_request = bank_bus.admission_quarantine || bank_bus.release_quarantine ||
      bank_bus.reader_quarantine || bank_bus.scrub_quarantine;
  assign rebuild_request = bank_bus.scrub_rebuild;

  // bank state
  logic sweeping;
  logic [ENTRY_W-1:0] sweep_entry;
  logic quarantined;
  logic in_service;

  // free list
  logic [ENTRY_W-1:0] free_head;
  logic [ENTRY_W-1:0] free_tail;
  logic [FREE_COUNT_W-1:0] free_count;
  logic [BANK_STATE_COUNT_W-1:0] free_state_corrected;
  logic [BANK_STATE_COUNT_W-1:0] free_state_uncorrectable;
  logic free_empty;
  logic head_pending;
  logic [ENTRY_W-1:0] popped_next;

  // prefetch of free entries
  logic [PREFETCH_DEPTH-1:0][ENTRY_W-1:0] prefetch_entries;
  logic [PREFETCH_DEPTH-1:0][ENTRY_W-1:0] prefetch_entries_next;
  logic [PREFETCH_FILL_W-1:0] prefetch_fill;
  logic [PREFETCH_FILL_W-1:0] prefetch_fill_next;
  logic prefetch_take;

  // appends waiting for their write
  logic [APPEND_DEPTH-1:0] append_queued;
  logic [APPEND_DEPTH-1:0] append_waited;
  logic [APPEND_DEPTH-1:0][ENTRY_W-1:0] append_entries;
  record_t [APPEND_DEPTH-1:0] append_records;
  link_t [APPEND_DEPTH-1:0] append_links;
  logic [APPEND_DEPTH-1:0] append_queued_next;
  logic [APPEND_DEPTH-1:0] append_waited_next;
  logic [APPEND_DEPTH-1:0][ENTRY_W-1:0] append_entries_next;
  record_t [APPEND_DEPTH-1:0] append_records_next;
  link_t [APPEND_DEPTH-1:0] append_links_next;
  logic append_due;
  logic append_slot;

  // slot grants
  logic splice_discard;
  logic splice_ready;
  logic splice_grant;
  logic splice_to_empty;
  logic splice_link_write;
  logic append_grant;
  logic read_ready;
  logic read_grant;
  logic pop_possible;
  logic pop_grant;
  logic [ENTRY_W-1:0] pop_entry;
  logic sweep_grant;
  logic sweep_last;
  logic rebuild_start;
  logic data_port_free;
  logic link_port_free;
  logic scrub_data_room;
  logic scrub_data_ready;
  logic scrub_data_grant;
  logic scrub_link_room;
  logic scrub_link_ready;
  logic scrub_link_grant;
  logic writeback_data_grant;
  logic [ENTRY_W-1:0] writeback_data_entry;
  record_t writeback_data_value;
  logic writeback_link_grant;
  logic [ENTRY_W-1:0] writeback_link_entry;
  link_t writeback_link_value;

  // memory ports
  logic data_enable;
  logic data_write;
  logic [ENTRY_W-1:0] data_address;
  logic [ENTRY_W-1:0] data_write_address;
  record_t data_write_value;
  logic [DATA_CODE_W-1:0] data_write_codeword;
  logic [DATA_CODE_W-1:0] data_read_codeword;
  logic link_enable;
  logic link_write;
  logic [ENTRY_W-1:0] link_address;
  logic [ENTRY_W-1:0] link_write_address;
  link_t link_write_value;
  logic [LINK_CODE_W-1:0] link_write_codeword;
  logic [LINK_CODE_W-1:0] link_read_codeword;

  // read pipeline, stage one is the ram access
  logic data1_read;
  logic data1_scrub;
  logic link1_read;
  logic link1_pop;
  logic link1_scrub;
  logic link1_prefetched;
  logic [ENTRY_W-1:0] link1_entry;
  record_t data_decoded;
  logic data_decode_corrected;
  logic data_decode_uncorrectable;
  link_t link_decoded;
  logic link_decode_corrected;
  logic link_decode_uncorrectable;

  // stage two holds the corrected words
  logic data2_read;
  record_t data2_record;
  logic data2_corrected;
  logic data2_uncorrectable;
  logic link2_valid;
  logic link2_prefetched;
  logic link2_pop;
  link_t link2_link;
  logic link2_corrected;
  logic link2_uncorrectable;
  logic [ENTRY_W-1:0] link2_entry;

  // quarantine
  logic scrub_prefetched;
  logic link_error_found;
  logic state_error_found;
  logic quarantine_set;

  assign in_service = !quarantined && !sweeping;
  assign free_empty = free_count == '0;

  // port arbitration
  assign append_due = append_queued[0] && append_waited[0];

  // A splice is taken and dropped while the bank is out of service or its free-list registers
  // cannot be decoded. An empty list changes nothing.
  assign splice_discard = quarantined || sweeping || state_error_found || splice_list.count == '0;

  // An append that has already waited a cycle behind a splice holds splice_ready low, so every
  // append is written within two cycles of its issue.
  assign splice_ready = splice_discard || !append_due;
  assign splice_grant = splice_valid && splice_ready && !splice_discard;
  assign splice_to_empty = splice_grant && free_empty;
  assign splice_link_write = splice_grant && !free_empty;

  assign append_grant = append_queued[0] && !splice_grant;

  assign read_ready = !splice_grant && !append_queued[0];
  assign read_grant = read_valid && read_ready;

  // The next pop may use the link word of the previous pop straight from stage two.
  assign pop_entry = head_pending ? link2_link.next : free_head;
  assign pop_possible = in_service && !state_error_found && !free_empty &&
      prefetch_fill < PREFETCH_FILL_W'(PREFETCH_DEPTH) &&
      (!head_pending || (link2_pop && !link2_uncorrectable));
  assign pop_grant = pop_possible && !splice_grant && !append_queued[0] && !read_grant;

  assign sweep_grant = sweeping && !append_queued[0] && !read_grant;
  assign sweep_last = sweep_grant && sweep_entry == LAST_ENTRY;
  assign rebuild_start = rebuild_request && quarantined && !sweeping;

  assign data_port_free = !append_grant && !read_grant && !sweep_grant;
  assign link_port_free = !splice_grant && !append_grant && !read_grant && !pop_grant &&
      !sweep_grant;

  // each port serves its own walker, after any write-back of its scrub pipeline
  assign scrub_data_ready = !sweeping && scrub_data_room && data_port_free && !writeback_data_grant;
  assign scrub_data_grant = scrub_data_valid && scrub_data_ready;
  assign scrub_link_ready = !sweeping && scrub_link_room && link_port_free && !writeback_link_grant;
  assign scrub_link_grant = scrub_link_valid && scrub_link_ready;

  // data port
  assign data_enable = append_grant || read_grant || sweep_grant || writeback_data_grant ||
      scrub_data_grant;
  assign data_write = append_grant || sweep_grant || writeback_data_grant;

  always_comb begin
    data_write_address = sweep_entry;
    data_write_value   = '0;
    if (append_grant) begin
      data_write_address = append_entries[0];
      data_write_value   = append_records[0];
    end else if (writeback_data_grant) begin
      data_write_address = writeback_data_entry;
      data_write_value   = writeback_data_value;
    end
  end

  always_comb begin
    data_address = data_write_address;
    if (read_grant) begin
      data_address = read_entry;
    end else if (scrub_data_grant) begin
      data_address = scrub_data_entry;
    end
  end

  khb_secded_encode #(
      .DATA_W(RECORD_W)
  ) u_data_encode (
      .data(data_write_value),
      .codeword(data_write_codeword)
  );

  khb_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_CODE_W)
  ) u_data_ram (
      .clk(clk),
      .enable(data_enable),
      .write(data_write),
      .address(data_address[ADDRESS_W-1:0]),
      .write_data(data_write_codeword),
      .read_data(data_read_codeword)
  );

  // link port
  assign link_enable = splice_link_write || append_grant || read_grant || pop_grant ||
      sweep_grant || writeback_link_grant || scrub_link_grant;
  assign link_write = splice_link_write || append_grant || sweep_grant || writeback_link_grant;

  always_comb begin
    link_write_address = sweep_entry;
    link_write_value = '0;
    link_write_value.next = sweep_entry + 1'b1;
    if (splice_grant) begin
      link_write_address = free_tail;
      link_write_value.next = splice_list.head;
    end else if (append_grant) begin
      link_write_address = append_entries[0];
      link_write_value   = append_links[0];
    end else if (writeback_link_grant) begin
      link_write_address = writeback_link_entry;
      link_write_value   = writeback_link_value;
    end
  end

  always_comb begin
    link_address = link_write_address;
    if (read_grant) begin
      link_address = read_entry;
    end else if (pop_grant) begin
      link_address = pop_entry;
    end else if (scrub_link_grant) begin
      link_address = scrub_link_entry;
    end
  end

  khb_secded_encode #(
      .DATA_W(LINK_W)
  ) u_link_encode (
      .data(link_write_value),
      .codeword(link_write_codeword)
  );

  khb_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(LINK_CODE_W)
  ) u_link_ram (
      .clk(clk),
      .enable(link_enable),
      .write(link_write),
      .address(link_address[ADDRESS_W-1:0]),
      .write_data(link_write_codeword),
      .read_data(link_read_codeword)
  );

  // stage one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data1_read <= 1'b0;
      data1_scrub <= 1'b0;
      link1_read <= 1'b0;
      link1_pop <= 1'b0;
      link1_scrub <= 1'b0;
      link1_prefetched <= 1'b0;
    end else begin
      data1_read <= read_grant;
      data1_scrub <= scrub_data_grant;
      link1_read <= read_grant;
      link1_pop <= pop_grant;
      link1_scrub <= scrub_link_grant;
      link1_prefetched <= scrub_link_grant && scrub_prefetched;
    end
  end

  always_ff @(posedge clk) begin
    link1_entry <= pop_entry;
  end

  khb_secded_decode #(
      .DATA_W(RECORD_W)
  ) u_data_decode (
      .codeword(data_read_codeword),
      .data(data_decoded),
      .corrected(data_decode_corrected),
      .uncorrectable(data_decode_uncorrectable)
  );

  khb_secded_decode #(
      .DATA_W(LINK_W)
  ) u_link_decode (
      .codeword(link_read_codeword),
      .data(link_decoded),
      .corrected(link_decode_corrected),
      .uncorrectable(link_decode_uncorrectable)
  );

  // A pop in flight on the entry whose link a splice writes now takes the spliced head.
  always_comb begin
    popped_next = link_decoded.next;
    if (splice_link_write && free_tail == link1_entry) begin
      popped_next = splice_list.head;
    end
  end

  // stage two
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data2_read <= 1'b0;
      data2_corrected <= 1'b0;
      data2_uncorrectable <= 1'b0;
      link2_valid <= 1'b0;
      link2_prefetched <= 1'b0;
      link2_pop <= 1'b0;
      link2_corrected <= 1'b0;
      link2_uncorrectable <= 1'b0;
    end else begin
      data2_read <= data1_read;
      data2_corrected <= (data1_read || data1_scrub) && data_decode_corrected;
      data2_uncorrectable <= (data1_read || data1_scrub) && data_decode_uncorrectable;
      link2_valid <= link1_read || link1_pop || link1_scrub;
      link2_prefetched <= link1_prefetched;
      link2_pop <= link1_pop && !splice_to_empty && !rebuild_start;
      link2_corrected <= (link1_read || link1_pop || link1_scrub) && link_decode_corrected;
      link2_uncorrectable <= (link1_read || link1_pop || link1_scrub) && link_decode_uncorrectable;
    end
  end

  always_ff @(posedge clk) begin
    data2_record <= data_decoded;
    link2_link.column <= link_decoded.column;
    link2_link.next <= link1_pop ? popped_next : link_decoded.next;
    link2_entry <= link1_entry;
  end

  // read response
  assign bank_bus.read_ready = read_ready;
  assign bank_bus.response_valid = data2_read;
  assign bank_bus.response_record = data2_record;
  assign bank_bus.response_record_error = data2_uncorrectable;
  assign bank_bus.response_link = link2_link;
  assign bank_bus.response_link_error = link2_uncorrectable;

  // error pulses
  assign data_corrected = data2_corrected;
  assign data_uncorrectable = data2_uncorrectable;
  assign link_corrected = link2_corrected;
  assign link_uncorrectable = link2_uncorrectable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_corrected <= '0;
      state_uncorrectable <= '0;
    end else begin
      state_corrected <= free_state_corrected;
      state_uncorrectable <= quarantined ? '0 : free_state_uncorrectable;
    end
  end

  // coded free list
  khb_bank_free_list #(
      .DEPTH(DEPTH)
  ) u_free_list (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_last(sweep_last),
      .rebuild_start(rebuild_start),
      .quarantined(quarantined),
      .splice_grant(splice_grant),
      .splice_to_empty(splice_to_empty),
      .splice_link_write(splice_link_write),
      .splice_list(splice_list),
      .pop_grant(pop_grant),
      .link2_pop(link2_pop),
      .link2_uncorrectable(link2_uncorrectable),
      .link2_next(link2_link.next),
      .link2_entry(link2_entry),
      .free_head(free_head),
      .free_tail(free_tail),
      .free_count(free_count),
      .head_pending(head_pending),
      .state_error(state_error_found),
      .state_corrected(free_state_corrected),
      .state_uncorrectable(free_state_uncorrectable)
  );

  // prefetch of free entries
  assign prefetch_take = append_valid && prefetch_fill != '0;

  always_comb begin
    prefetch_entries_next = prefetch_entries;
    prefetch_fill_next = prefetch_fill;
    if (prefetch_take) begin
      prefetch_entries_next[0] = prefetch_entries[1];
      prefetch_fill_next = prefetch_fill - 1'b1;
    end
    if (pop_grant) begin
      prefetch_entries_next[prefetch_fill_next[0]] = pop_entry;
      prefetch_fill_next = prefetch_fill_next + 1'b1;
    end
  end

  // Prefetched entries stay in place when the bank is quarantined, so an append already
  // reserved by admission still lands on its own entry. They are dropped by a rebuild.
  always_ff @(posedge clk) begin
    if (!rst_n || rebuild_start) begin
      prefetch_fill <= '0;
    end else begin
      prefetch_fill <= prefetch_fill_next;
    end
  end

  always_ff @(posedge clk) begin
    prefetch_entries <= prefetch_entries_next;
  end

  assign bank_bus.prefetch_count = in_service ? prefetch_fill : '0;
  assign bank_bus.prefetch_entry = prefetch_entries[0];
  assign bank_bus.has_free = in_service && (!free_empty || prefetch_fill != '0);
  assign bank_bus.in_service = in_service;

  // append queue
  always_comb begin
    append_queued_next  = append_queued;
    append_waited_next  = append_waited;
    append_entries_next = append_entries;
    append_records_next = append_records;
    append_links_next   = append_links;
    if (append_grant) begin
      append_queued_next = {1'b0, append_queued[APPEND_DEPTH-1:1]};
      append_waited_next = {1'b0, append_waited[APPEND_DEPTH-1:1]};
      append_entries_next[0] = append_entries[1];
      append_records_next[0] = append_records[1];
      append_links_next[0] = append_links[1];
    end
    append_waited_next = append_waited_next | append_queued_next;
    append_slot = append_queued_next[0];
    if (append_valid) begin
      append_queued_next[append_slot]  = 1'b1;
      append_waited_next[append_slot]  = 1'b0;
      append_entries_next[append_slot] = prefetch_entries[0];
      append_records_next[append_slot] = append_record;
      append_links_next[append_slot]   = append_link;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      append_queued <= '0;
      append_waited <= '0;
    end else begin
      append_queued <= append_queued_next;
      append_waited <= append_waited_next;
    end
  end

  always_ff @(posedge clk) begin
    append_entries <= append_entries_next;
    append_records <= append_records_next;
    append_links   <= append_links_next;
  end

  assign bank_bus.splice_ready = splice_ready;

  // relink sweep
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping <= 1'b1;
      sweep_entry <= '0;
    end else if (rebuild_start) begin
      sweeping <= 1'b1;
      sweep_entry <= '0;
    end else if (sweep_grant) begin
      sweep_entry <= sweep_entry + 1'b1;
      if (sweep_last) begin
        sweeping <= 1'b0;
      end
    end
  end

  assign bank_bus.sweeping = sweeping;

  // quarantine
  // A link scrub of an entry that is prefetched or waits for its append quarantines nothing,
  // because the pop has already taken its next pointer and the append rewrites the whole word.
  always_comb begin
    scrub_prefetched = 1'b0;
    for (int index = 0; index < PREFETCH_DEPTH; index++) begin
      if (PREFETCH_FILL_W'(index) < prefetch_fill && prefetch_entries[index] == scrub_link_entry) begin
        scrub_prefetched = 1'b1;
      end
    end
    for (int index = 0; index < APPEND_DEPTH; index++) begin
      if (append_queued[index] && append_entries[index] == scrub_link_entry) begin
        scrub_prefetched = 1'b1;
      end
    end
  end

  assign link_error_found = link2_valid && link2_uncorrectable && !link2_prefetched;
  assign quarantine_set = !sweeping &&
      (link_error_found || state_error_found || quarantine_request);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quarantined <= 1'b0;
    end else if (sweep_last) begin
      quarantined <= 1'b0;
    end else if (quarantine_set) begin
      quarantined <= 1'b1;
    end
  end

  assign bank_bus.quarantined = quarantined;
  assign bank_bus.free_count  = free_count;

  // scrub pipelines and write-back queues, one per port
  khb_bank_scrub #(
      .WIDTH(RECORD_W)
  ) u_data_scrub (
      .clk(clk),
      .rst_n(rst_n),
      .scrub_grant(scrub_data_grant),
      .scrub_entry(scrub_data_entry),
      .write(data_write),
      .write_address(data_write_address),
      .read_corrected(data2_corrected),
      .read_uncorrectable(data2_uncorrectable),
      .read_data(data2_record),
      .port_free(data_port_free),
      .writeback_grant(writeback_data_grant),
      .writeback_entry(writeback_data_entry),
      .writeback_data(writeback_data_value),
      .scrub_room(scrub_data_room),
      .scrub_done(bank_bus.scrub_data_done),
      .scrub_corrected(bank_bus.scrub_data_corrected),
      .scrub_uncorrectable(bank_bus.scrub_data_uncorrectable),
      .scrub_written(bank_bus.scrub_data_written)
  );

  khb_bank_scrub #(
      .WIDTH(LINK_W)
  ) u_link_scrub (
      .clk(clk),
      .rst_n(rst_n),
      .scrub_grant(scrub_link_grant),
      .scrub_entry(scrub_link_entry),
      .write(link_write),
      .write_address(link_write_address),
      .read_corrected(link2_corrected),
      .read_uncorrectable(link2_uncorrectable),
      .read_data(link2_link),
      .port_free(link_port_free),
      .writeback_grant(writeback_link_grant),
      .writeback_entry(writeback_link_entry),
      .writeback_data(writeback_link_value),
      .scrub_room(scrub_link_room),
      .scrub_done(bank_bus.scrub_link_done),
      .scrub_corrected(bank_bus.scrub_link_corrected),
      .scrub_uncorrectable(bank_bus.scrub_link_uncorrectable),
      .scrub_written(bank_bus.scrub_link_written)
  );

  assign bank_bus.scrub_data_ready = scrub_data_ready;
  assign bank_bus.scrub_link_ready = scrub_link_ready;

endmodule
