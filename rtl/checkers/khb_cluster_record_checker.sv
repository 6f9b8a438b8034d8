module khb_cluster_record_checker
  import khb_pkg::*;
  import khb_cluster_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // fill requests
    input logic fill_valid,
    input logic fill_ready,
    input fill_op_e fill_op,
    input logic fill_last,
    input logic [WORD_W-1:0] fill_word,

    // context store ports
    input logic store_write,
    input logic [STORE_ADDRESS_W-1:0] write_address,
    input store_word_t write_word,
    input logic store_read,
    input logic [STORE_ADDRESS_W-1:0] read_address,
    input store_word_t read_word,

    // hand-over and release of a context
    input logic handover_valid,
    input logic handover_ready,
    input logic handover_context,
    input logic done,

    // seed keys, for the contexts that an upset has marked
    input seed_t seed_table[CONTEXTS][CONTEXT_RECORDS],
    input logic [CONTEXTS-1:0][RECORD_COUNT_W-1:0] seeds
);

  localparam logic [FIELD_COUNT_W-1:0] CAPACITY = FIELD_COUNT_W'(CONTEXT_RECORDS);
  localparam int HELD_W = $clog2(CONTEXT_SLOTS + 1);

  // The simulator can see a clock edge at time zero, before the testbench drives reset, so
  // the checks start once a reset has been seen.
  logic reset_seen;

  initial reset_seen = 1'b0;

  // A test that deposits an upset in a single copy of the emitter's counts sets this flag,
  // because the drain may then end before every entry is read.
  logic upset_in_flight;

  initial upset_in_flight = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      upset_in_flight <= 1'b0;
    end
  end

  logic checks_off;

  assign checks_off = !rst_n || !reset_seen || upset_in_flight;

  // fill request rules that cluster_record_once assumes: one event at a time, its summary
  // before its records, no more records than announced or than a context holds, and the last
  // flag where they end
  logic fill_taken;
  logic event_open;
  logic summary_seen;
  logic [FIELD_COUNT_W-1:0] announced;
  logic [FIELD_COUNT_W-1:0] taken;
  logic [FIELD_COUNT_W-1:0] fill_count;

  // only the count of a summary word is read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FIELD_COUNT_W-1:0] record_count_of(input summary_word_t summary);
    return summary.record_count;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign fill_taken = fill_valid && fill_ready;
  assign fill_count = record_count_of(fill_word);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_open <= 1'b0;
      summary_seen <= 1'b0;
      announced <= '0;
      taken <= '0;
    end else if (fill_taken) begin
      if (fill_op == FILL_HEADER) begin
        event_open <= 1'b1;
        summary_seen <= 1'b0;
        announced <= '0;
        taken <= '0;
      end else begin
        if (fill_last) begin
          event_open <= 1'b0;
        end
        if (fill_op == FILL_SUMMARY) begin
          summary_seen <= 1'b1;
          announced <= fill_count;
        end
        if (fill_op == FILL_RECORD) begin
          taken <= taken + 1'b1;
        end
      end
    end
  end

  fill_request_in_event :
  assert property (@(posedge clk) disable iff (checks_off)
      fill_valid |-> ((fill_op == FILL_HEADER) ? !event_open && !fill_last :
      (fill_op == FILL_SUMMARY) ? event_open && !summary_seen &&
      fill_last == (fill_count == '0) :
      (fill_op == FILL_RECORD) ? event_open && summary_seen && taken < announced &&
      taken < CAPACITY && fill_last == (taken + 1'b1 == announced || taken + 1'b1 == CAPACITY) :
      event_open && fill_last));

  // every record taken is written two cycles later
  logic [1:0] write_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_due <= '0;
    end else begin
      write_due <= {write_due[0], fill_taken && fill_op == FILL_RECORD && event_open};
    end
  end

  record_written :
  assert property (@(posedge clk) disable iff (checks_off) store_write == write_due[1]);

  // A seed key that fails its check marks its context until the context is released, because
  // an upset mask bit can send a record over a member or leave a member unread. The fields of
  // such a context carry the error bit.
  logic [CONTEXTS-1:0] marked;
  logic [CONTEXTS-1:0] key_failed;

  always_comb begin
    key_failed = '0;
    for (int index = 0; index < CONTEXTS; index++) begin
      for (int seed = 0; seed < CONTEXT_RECORDS; seed++) begin
        if (RECORD_COUNT_W'(seed) < seeds[index] && ^seed_table[index][seed]) begin
          key_failed[index] = 1'b1;
        end
      end
    end
  end

  // entries holding a record of the event in their context, and those read in its drain
  logic held[STORE_DEPTH];
  logic read[STORE_DEPTH];
  store_word_t word[STORE_DEPTH];
  logic [CONTEXTS-1:0][HELD_W-1:0] held_count;
  logic [HELD_W-1:0] read_count;
  logic draining;
  logic drained_context;
  logic handover_taken;
  logic write_context;
  logic read_context;
  logic read_back;
  logic [STORE_ADDRESS_W-1:0] read_back_address;
  logic read_now;

  assign handover_taken = handover_valid && handover_ready;
  assign write_context = write_address >= STORE_ADDRESS_W'(CONTEXT_SLOTS);
  assign read_context = read_address >= STORE_ADDRESS_W'(CONTEXT_SLOTS);
  assign read_now = store_read && draining && read_context == drained_context;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int address = 0; address < STORE_DEPTH; address++) begin
        held[address] <= 1'b0;
        read[address] <= 1'b0;
      end
      held_count <= '0;
      read_count <= '0;
      draining <= 1'b0;
      drained_context <= 1'b0;
      marked <= '0;
      read_back <= 1'b0;
    end else begin
      read_back <= store_read;
      marked <= marked | key_failed;
      if (store_write && !held[write_address]) begin
        held[write_address] <= 1'b1;
        held_count[write_context] <= held_count[write_context] + 1'b1;
      end
      if (read_now && !read[read_address]) begin
        read[read_address] <= 1'b1;
        read_count <= read_count + 1'b1;
      end
      if (done && draining) begin
        for (int address = 0; address < CONTEXT_SLOTS; address++) begin
          held[32'(drained_context)*CONTEXT_SLOTS+address] <= 1'b0;
          read[32'(drained_context)*CONTEXT_SLOTS+address] <= 1'b0;
        end
        held_count[drained_context] <= '0;
        read_count <= '0;
        draining <= 1'b0;
        marked[drained_context] <= 1'b0;
      end
      if (handover_taken) begin
        draining <= 1'b1;
        drained_context <= handover_context;
        read_count <= '0;
      end
    end
    if (store_write) begin
      word[write_address] <= write_word;
    end
    if (store_read) begin
      read_back_address <= read_address;
    end
  end

  // A record goes to an entry that holds none, in a context that is not being drained. The
  // entry is read once while its context is drained, gives back the word written, and the drain
  // ends only once every entry that holds a record has been read.
  entry_written_once :
  assert property (@(posedge clk) disable iff (checks_off)
      store_write && !marked[write_context] && !key_failed[write_context] |->
      !held[write_address] && !(draining && write_context == drained_context));

  entry_read_once :
  assert property (@(posedge clk) disable iff (checks_off)
      store_read && !marked[read_context] && !key_failed[read_context] |->
      read_now && held[read_address] && !read[read_address]);

  entry_read_as_written :
  assert property (@(posedge clk) disable iff (checks_off)
      read_back && held[read_back_address] && (^read_word == ^word[read_back_address]) |->
      read_word == word[read_back_address]);

  every_entry_read :
  assert property (@(posedge clk) disable iff (checks_off)
      done && draining && !marked[drained_context] && !key_failed[drained_context] |->
      read_count + HELD_W'(read_now && !read[read_address]) == held_count[drained_context]);

endmodule

bind khb_cluster_top khb_cluster_record_checker u_record_checker (
    .clk(clk),
    .rst_n(rst_n),
    .fill_valid(fill_bus.valid),
    .fill_ready(fill_bus.ready),
    .fill_op(fill_bus.op),
    .fill_last(fill_bus.last),
    .fill_word(fill_bus.word),
    .store_write(u_finder.u_store.write_enable),
    .write_address(u_finder.u_store.write_address),
    .write_word(u_finder.u_store.write_data),
    .store_read(context_bus.store_read),
    .read_address(context_bus.store_address),
    .read_word(context_bus.store_word),
    .handover_valid(context_bus.handover_valid),
    .handover_ready(context_bus.handover_ready),
    .handover_context(context_bus.handover_context),
    .done(context_bus.done),
    .seed_table(u_finder.seed_table),
    .seeds({u_finder.counts[1].seeds, u_finder.counts[0].seeds})
);
