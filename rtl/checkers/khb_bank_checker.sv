module khb_bank_checker
  import khb_pkg::*;
#(
    parameter int DEPTH = BANK_DEPTH,
    localparam int FREE_COUNT_W = $clog2(BANK_DEPTH + 1),
    localparam int PORTS = 2,
    localparam int TOTAL_W = FREE_COUNT_W + 2,
    localparam int ADDRESS_W = $clog2(DEPTH),
    localparam int DATA_CODE_W = RECORD_W + secded_check_width(RECORD_W),
    localparam int LINK_CODE_W = LINK_W + secded_check_width(LINK_W)
) (
    input logic clk,
    input logic rst_n,
    input logic in_service,
    input logic sweeping,
    input logic [FREE_COUNT_W-1:0] free_count,
    input logic [1:0] prefetch_fill,
    input logic [1:0][ENTRY_W-1:0] prefetch_entries,
    input logic [ENTRY_W-1:0] free_tail,
    input logic splice_link_write,
    input logic link1_pop,
    input logic [ENTRY_W-1:0] link1_entry,
    input logic link2_pop,
    input logic link2_uncorrectable,
    input logic [ENTRY_W-1:0] link2_entry,
    input logic append_valid,
    input logic splice_grant,
    input logic [LIST_COUNT_W-1:0] splice_count,
    input logic read_grant,
    input logic data2_read,
    input logic append_grant,
    input logic pop_grant,
    input logic sweep_grant,
    input logic writeback_data_grant,
    input logic writeback_link_grant,
    input logic scrub_data_grant,
    input logic scrub_link_grant,
    input logic [1:0] append_queued,
    input logic append_due,
    input logic [ENTRY_W-1:0] read_entry,
    input logic [ENTRY_W-1:0] append_entry,
    input logic [ENTRY_W-1:0] splice_head,
    input logic [ENTRY_W-1:0] splice_tail,
    input logic data_write,
    input logic [ENTRY_W-1:0] data_write_address,
    input logic link_write,
    input logic [ENTRY_W-1:0] link_write_address,
    input logic [ENTRY_W-1:0] scrub_data_entry,
    input logic [ENTRY_W-1:0] scrub_link_entry,
    input logic [PORTS-1:0] scrub1_valid,
    input logic [PORTS-1:0][ENTRY_W-1:0] scrub1_entry,
    input logic [PORTS-1:0] scrub2_valid,
    input logic [PORTS-1:0][ENTRY_W-1:0] scrub2_entry,
    input logic [PORTS-1:0] scrub2_corrected,
    input logic [PORTS-1:0] scrub2_uncorrectable,
    input logic [PORTS-1:0] scrub2_stays,
    input logic [PORTS-1:0][1:0] scrub_queued,
    input logic [PORTS-1:0] scrub_queue_leave,
    input logic [PORTS-1:0][1:0][ENTRY_W-1:0] scrub_queue_entry,
    input logic [PORTS-1:0][1:0] scrub_queue_corrected,
    input logic [PORTS-1:0][1:0] scrub_queue_uncorrectable,

    // ram ports
    input logic data_ram_enable,
    input logic data_ram_write,
    input logic [ADDRESS_W-1:0] data_ram_address,
    input logic [DATA_CODE_W-1:0] data_ram_write_data,
    input logic [DATA_CODE_W-1:0] data_ram_read_data,
    input logic link_ram_enable,
    input logic link_ram_write,
    input logic [ADDRESS_W-1:0] link_ram_address,
    input logic [LINK_CODE_W-1:0] link_ram_write_data,
    input logic [LINK_CODE_W-1:0] link_ram_read_data,

    // data scrub pipeline ports
    input logic data_scrub_write,
    input logic [ENTRY_W-1:0] data_scrub_write_address,
    input logic data_scrub_grant,
    input logic [ENTRY_W-1:0] data_scrub_entry,
    input logic data_scrub_room,
    input logic data_scrub_port_free,
    input logic data_scrub_writeback,
    input record_t data_scrub_writeback_data,
    input logic data_scrub_read,
    input record_t data_scrub_read_data,
    input logic data_scrub_read_corrected,
    input logic data_scrub_read_uncorrectable,

    // link scrub pipeline ports
    input logic link_scrub_write,
    input logic [ENTRY_W-1:0] link_scrub_write_address,
    input logic link_scrub_grant,
    input logic [ENTRY_W-1:0] link_scrub_entry,
    input logic link_scrub_room,
    input logic link_scrub_port_free,
    input logic link_scrub_writeback,
    input link_t link_scrub_writeback_data,
    input logic link_scrub_read,
    input link_t link_scrub_read_data,
    input logic link_scrub_read_corrected,
    input logic link_scrub_read_uncorrectable
);

  // The simulator can see a clock edge at time zero, before the testbench drives reset, so
  // the checks start once a reset has been seen.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // A check that looks back n cycles waits until rst_n has been high for n cycles, because the
  // ports still show the state from before the reset during a reset cycle.
  logic [1:0] running;

  always_ff @(posedge clk) begin
    running <= {running[0], rst_n};
  end

  // entries appended and not yet spliced back
  logic [TOTAL_W-1:0] listed;

  always_ff @(posedge clk) begin
    if (!rst_n || !in_service) begin
      listed <= '0;
    end else begin
      listed <= listed + TOTAL_W'(append_valid) -
          (splice_grant ? TOTAL_W'(splice_count) : TOTAL_W'(0));
    end
  end

  // a case that deposits a free count no decoder can see sets this plusarg
  bit undetected_upsets;

  initial undetected_upsets = $test$plusargs("khb_undetected_upsets");

  entries_conserved :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || undetected_upsets)
      in_service |-> TOTAL_W'(free_count) + TOTAL_W'(prefetch_fill) + listed ==
      TOTAL_W'(DEPTH));

  free_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      free_count <= FREE_COUNT_W'(DEPTH));

  prefetch_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) prefetch_fill <= 2'd2);

  append_needs_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      append_valid |-> prefetch_fill != '0);

  no_append_while_sweeping :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) append_valid |-> !sweeping);

  // a splice never links onto an entry that has been handed out
  splice_tail_is_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      splice_link_write |-> !(prefetch_fill != '0 && prefetch_entries[0] == free_tail) &&
      !(prefetch_fill == 2'd2 && prefetch_entries[1] == free_tail));

  // a splice never writes the link of an entry whose pop is in flight
  splice_misses_pop_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      splice_link_write |-> !(link1_pop && link1_entry == free_tail) &&
      !(link2_pop && !link2_uncorrectable && link2_entry == free_tail));

  // slot grants
  one_data_operation :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
      {append_grant, read_grant, sweep_grant, writeback_data_grant, scrub_data_grant}
  ));

  one_link_operation :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
      {
        splice_grant,
        append_grant,
        read_grant,
        pop_grant,
        sweep_grant,
        writeback_link_grant,
        scrub_link_grant
      }
  ));

  // appends
  append_written_in_time :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) append_due |-> append_grant);

  append_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      append_valid && (&append_queued) |-> append_grant);

  // read responses
  response_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      read_grant |-> ##2 data2_read);

  response_only_for_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !(&running))
      data2_read |-> $past(
      read_grant, 2
  ));

  // scrub pipelines, data port first
  for (genvar port = 0; port < PORTS; port++) begin : g_scrub_queue
    scrub_queue_room :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        scrub2_stays[port] && (&scrub_queued[port]) |-> scrub_queue_leave[port]);
  end

  both_walkers_served :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      scrub_data_grant && scrub_link_grant);

  // Each word keeps two flags from its last scrub read on. One is set by any write other than
  // a write-back, the other by an uncorrectable scrub read.
  logic data_dirty[DEPTH];
  logic link_dirty[DEPTH];
  logic data_bad  [DEPTH];
  logic link_bad  [DEPTH];

  always @(posedge clk) begin
    if (scrub_data_grant) begin
      data_dirty[scrub_data_entry] <= 1'b0;
    end
    if (scrub_link_grant) begin
      link_dirty[scrub_link_entry] <= 1'b0;
    end
    if (data_write && !writeback_data_grant) begin
      data_dirty[data_write_address] <= 1'b1;
    end
    if (link_write && !writeback_link_grant) begin
      link_dirty[link_write_address] <= 1'b1;
    end
    if (scrub2_valid[0]) begin
      data_bad[scrub2_entry[0]] <= scrub2_uncorrectable[0];
    end
    if (scrub2_valid[1]) begin
      link_bad[scrub2_entry[1]] <= scrub2_uncorrectable[1];
    end
  end

  no_write_back_of_uncorrectable_data :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      writeback_data_grant |-> !data_bad[data_write_address]);

  no_write_back_of_uncorrectable_link :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      writeback_link_grant |-> !link_bad[link_write_address]);

  no_write_back_over_newer_data :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      writeback_data_grant |-> !data_dirty[data_write_address]);

  no_write_back_over_newer_link :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      writeback_link_grant |-> !link_dirty[link_write_address]);

  // ram ports as each scrub pipeline sees them
  logic [DATA_CODE_W-1:0] data_writeback_codeword;
  logic [LINK_CODE_W-1:0] link_writeback_codeword;
  record_t data_ram_decoded;
  logic data_ram_corrected;
  logic data_ram_uncorrectable;
  link_t link_ram_decoded;
  logic link_ram_corrected;
  logic link_ram_uncorrectable;

  khb_secded_encode #(
      .DATA_W(RECORD_W)
  ) u_data_encode (
      .data(data_scrub_writeback_data),
      .codeword(data_writeback_codeword)
  );

  khb_secded_encode #(
      .DATA_W(LINK_W)
  ) u_link_encode (
      .data(link_scrub_writeback_data),
      .codeword(link_writeback_codeword)
  );

  khb_secded_decode #(
      .DATA_W(RECORD_W)
  ) u_data_decode (
      .codeword(data_ram_read_data),
      .data(data_ram_decoded),
      .corrected(data_ram_corrected),
      .uncorrectable(data_ram_uncorrectable)
  );

  khb_secded_decode #(
      .DATA_W(LINK_W)
  ) u_link_decode (
      .codeword(link_ram_read_data),
      .data(link_ram_decoded),
      .corrected(link_ram_corrected),
      .uncorrectable(link_ram_uncorrectable)
  );

  data_scrub_sees_every_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      data_scrub_write == (data_ram_enable && data_ram_write));

  data_scrub_sees_write_address :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      data_scrub_write |-> data_ram_address == data_scrub_write_address);

  data_scrub_read_in_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      data_scrub_grant |-> data_ram_enable && !data_ram_write &&
      data_ram_address == data_scrub_entry && data_scrub_room && data_scrub_port_free &&
      !data_scrub_writeback);

  data_write_back_in_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      data_scrub_writeback |-> data_scrub_port_free && data_scrub_write &&
      data_ram_write_data == data_writeback_codeword);

  data_free_cycle_writes_only_write_back :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      data_scrub_write && data_scrub_port_free |-> data_scrub_writeback);

  link_scrub_sees_every_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      link_scrub_write == (link_ram_enable && link_ram_write));

  link_scrub_sees_write_address :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      link_scrub_write |-> link_ram_address == link_scrub_write_address);

  link_scrub_read_in_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      link_scrub_grant |-> link_ram_enable && !link_ram_write &&
      link_ram_address == link_scrub_entry && link_scrub_room && link_scrub_port_free &&
      !link_scrub_writeback);

  link_write_back_in_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      link_scrub_writeback |-> link_scrub_port_free && link_scrub_write &&
      link_ram_write_data == link_writeback_codeword);

  link_free_cycle_writes_only_write_back :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      link_scrub_write && link_scrub_port_free |-> link_scrub_writeback);

  // second stage of each scrub read
  data_scrub_gets_its_word :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      data_scrub_read |=> data_scrub_read_data == $past(
      data_ram_decoded
  ));

  data_scrub_gets_its_corrected_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      data_scrub_read |=> data_scrub_read_corrected == $past(
      data_ram_corrected
  ));

  data_scrub_gets_its_uncorrectable_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      data_scrub_read |=> data_scrub_read_uncorrectable == $past(
      data_ram_uncorrectable
  ));

  link_scrub_gets_its_word :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      link_scrub_read |=> link_scrub_read_data == $past(
      link_ram_decoded
  ));

  link_scrub_gets_its_corrected_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      link_scrub_read |=> link_scrub_read_corrected == $past(
      link_ram_corrected
  ));

  link_scrub_gets_its_uncorrectable_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      link_scrub_read |=> link_scrub_read_uncorrectable == $past(
      link_ram_uncorrectable
  ));

  // scrub corrections that meet other requests on the same word
  localparam int MEET_KINDS = 4;
  localparam int MEET_READ = 0;
  localparam int MEET_APPEND = 1;
  localparam int MEET_SPLICE = 2;
  localparam int MEET_RELEASE = 3;
  localparam int MEETINGS_W = 16;

  function automatic logic [MEET_KINDS-1:0] meets(input logic [ENTRY_W-1:0] entry,
                                                  input logic link);
    logic [MEET_KINDS-1:0] kinds;
    kinds[MEET_READ] = read_grant && read_entry == entry;
    kinds[MEET_APPEND] = append_grant && append_entry == entry;
    kinds[MEET_SPLICE] = link && splice_link_write && free_tail == entry;
    kinds[MEET_RELEASE] = splice_grant && (splice_head == entry || splice_tail == entry);
    return kinds;
  endfunction

  logic [PORTS-1:0][MEET_KINDS-1:0] early_meets;
  logic [MEET_KINDS-1:0] correction_meets;

  always @(posedge clk) begin
    for (int port = 0; port < PORTS; port++) begin
      early_meets[port] <= scrub1_valid[port] ? meets(scrub1_entry[port], port == 1) : '0;
    end
  end

  always_comb begin
    correction_meets = '0;
    for (int port = 0; port < PORTS; port++) begin
      if (scrub2_valid[port] && scrub2_corrected[port] && !scrub2_uncorrectable[port]) begin
        correction_meets = correction_meets | early_meets[port] |
            meets(scrub2_entry[port], port == 1);
      end
      for (int index = 0; index < 2; index++) begin
        if (scrub_queued[port][index] && scrub_queue_corrected[port][index] &&
            !scrub_queue_uncorrectable[port][index]) begin
          correction_meets = correction_meets | meets(scrub_queue_entry[port][index], port == 1);
        end
      end
    end
  end

  correction_meets_read :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) correction_meets[MEET_READ]);

  correction_meets_append :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) correction_meets[MEET_APPEND]);

  correction_meets_splice :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) correction_meets[MEET_SPLICE]);

  correction_meets_release :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      correction_meets[MEET_RELEASE]);

  // Hit counters for tests. They count cycles, survive resets and saturate.
  logic [MEETINGS_W-1:0] read_meetings  /* verilator public_flat_rd */;
  logic [MEETINGS_W-1:0] append_meetings  /* verilator public_flat_rd */;
  logic [MEETINGS_W-1:0] splice_meetings  /* verilator public_flat_rd */;
  logic [MEETINGS_W-1:0] release_meetings  /* verilator public_flat_rd */;

  initial begin
    read_meetings = '0;
    append_meetings = '0;
    splice_meetings = '0;
    release_meetings = '0;
  end

  function automatic logic [MEETINGS_W-1:0] tally(input logic [MEETINGS_W-1:0] count,
                                                  input logic hit);
    return (hit && count != '1) ? count + 1'b1 : count;
  endfunction

  always @(posedge clk) begin
    if (rst_n && reset_seen) begin
      read_meetings <= tally(read_meetings, correction_meets[MEET_READ]);
      append_meetings <= tally(append_meetings, correction_meets[MEET_APPEND]);
      splice_meetings <= tally(splice_meetings, correction_meets[MEET_SPLICE]);
      release_meetings <= tally(release_meetings, correction_meets[MEET_RELEASE]);
    end
  end

endmodule

bind khb_bank khb_bank_checker #(
    .DEPTH(DEPTH)
) u_checker (
    .*,
    .splice_count(splice_list.count),
    .splice_head(splice_list.head),
    .splice_tail(splice_list.tail),
    .append_entry(append_entries[0]),
    .scrub1_valid({u_link_scrub.scrub1_valid, u_data_scrub.scrub1_valid}),
    .scrub1_entry({u_link_scrub.scrub1_entry, u_data_scrub.scrub1_entry}),
    .scrub2_valid({u_link_scrub.scrub2_valid, u_data_scrub.scrub2_valid}),
    .scrub2_entry({u_link_scrub.scrub2_entry, u_data_scrub.scrub2_entry}),
    .scrub2_corrected({u_link_scrub.read_corrected, u_data_scrub.read_corrected}),
    .scrub2_uncorrectable({u_link_scrub.read_uncorrectable, u_data_scrub.read_uncorrectable}),
    .scrub2_stays({u_link_scrub.scrub2_stays, u_data_scrub.scrub2_stays}),
    .scrub_queued({u_link_scrub.scrub_queued, u_data_scrub.scrub_queued}),
    .scrub_queue_leave({u_link_scrub.scrub_queue_leave, u_data_scrub.scrub_queue_leave}),
    .scrub_queue_entry({u_link_scrub.scrub_queue_entry, u_data_scrub.scrub_queue_entry}),
    .scrub_queue_corrected({
      u_link_scrub.scrub_queue_corrected, u_data_scrub.scrub_queue_corrected
    }),
    .scrub_queue_uncorrectable({
      u_link_scrub.scrub_queue_uncorrectable, u_data_scrub.scrub_queue_uncorrectable
    }),
    .data_ram_enable(u_data_ram.enable),
    .data_ram_write(u_data_ram.write),
    .data_ram_address(u_data_ram.address),
    .data_ram_write_data(u_data_ram.write_data),
    .data_ram_read_data(u_data_ram.read_data),
    .link_ram_enable(u_link_ram.enable),
    .link_ram_write(u_link_ram.write),
    .link_ram_address(u_link_ram.address),
    .link_ram_write_data(u_link_ram.write_data),
    .link_ram_read_data(u_link_ram.read_data),
    .data_scrub_write(u_data_scrub.write),
    .data_scrub_write_address(u_data_scrub.write_address),
    .data_scrub_grant(u_data_scrub.scrub_grant),
    .data_scrub_entry(u_data_scrub.scrub_entry),
    .data_scrub_room(u_data_scrub.scrub_room),
    .data_scrub_port_free(u_data_scrub.port_free),
    .data_scrub_writeback(u_data_scrub.writeback_grant),
    .data_scrub_writeback_data(u_data_scrub.writeback_data),
    .data_scrub_read(u_data_scrub.scrub1_valid),
    .data_scrub_read_data(u_data_scrub.read_data),
    .data_scrub_read_corrected(u_data_scrub.read_corrected),
    .data_scrub_read_uncorrectable(u_data_scrub.read_uncorrectable),
    .link_scrub_write(u_link_scrub.write),
    .link_scrub_write_address(u_link_scrub.write_address),
    .link_scrub_grant(u_link_scrub.scrub_grant),
    .link_scrub_entry(u_link_scrub.scrub_entry),
    .link_scrub_room(u_link_scrub.scrub_room),
    .link_scrub_port_free(u_link_scrub.port_free),
    .link_scrub_writeback(u_link_scrub.writeback_grant),
    .link_scrub_writeback_data(u_link_scrub.writeback_data),
    .link_scrub_read(u_link_scrub.scrub1_valid),
    .link_scrub_read_data(u_link_scrub.read_data),
    .link_scrub_read_corrected(u_link_scrub.read_corrected),
    .link_scrub_read_uncorrectable(u_link_scrub.read_uncorrectable)
);
