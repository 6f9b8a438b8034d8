module khb_cluster_finder
  import khb_pkg::*;
  import khb_cluster_pkg::*;
#(
    parameter bit TRIPLICATE = 1'b1
) (
    input logic clk,
    input logic rst_n,

    khb_cluster_fill_if.finder fill_bus,
    khb_cluster_context_if.finder context_bus,

    output logic contexts_empty,
    output logic vote_disagree
);

  localparam int SEEDS = CONTEXT_RECORDS;
  localparam int NEIGHBOUR_W = $clog2(NEIGHBOURS);
  localparam logic [RECORD_COUNT_W-1:0] RECORDS_FULL = RECORD_COUNT_W'(CONTEXT_RECORDS);

  typedef enum logic [1:0] {
    CONTEXT_FREE     = 2'd0,
    CONTEXT_FILLING  = 2'd1,
    CONTEXT_COMPLETE = 2'd2,
    CONTEXT_DRAINING = 2'd3
  } context_state_e;

  // The older context was opened first. It is handed over first when both are complete, and
  // a header opens it when it is free.
  typedef struct packed {
    logic older;
    context_state_e [CONTEXTS-1:0] state;
  } ownership_t;

  typedef struct packed {
    logic [RECORD_COUNT_W-1:0] records;
    logic [RECORD_COUNT_W-1:0] seeds;
    logic [RECORD_COUNT_W-1:0] raws;
  } context_counts_t;

  typedef struct packed {
    logic summary_seen;
    logic error;
    logic overflow;
  } context_flags_t;

  // record key as the compare sees it
  typedef struct packed {
    logic [OFFSET_W-1:0] offset;
    logic [COLUMN_W-1:0] column;
    logic [REGION_W-1:0] region;
  } key_t;

  // positions of a record around a seed, bit SEED_POSITION for the seed's own place
  function automatic logic [POSITIONS-1:0] placement(
      input logic [COLUMN_W-1:0] seed_column, input logic [REGION_W-1:0] seed_region,
      input logic [COLUMN_W-1:0] record_column, input logic [REGION_W-1:0] record_region);
    logic column_below;
    logic column_same;
    logic column_above;
    logic region_below;
    logic region_same;
    logic region_above;

    // Both sides carry one more bit, so no column or region wraps at its ends.
    column_below = {1'b0, record_column} + 1'b1 == {1'b0, seed_column};
    column_same  = record_column == seed_column;
    column_above = {1'b0, record_column} == {1'b0, seed_column} + 1'b1;
    region_below = {1'b0, record_region} + 1'b1 == {1'b0, seed_region};
    region_same  = record_region == seed_region;
    region_above = {1'b0, record_region} == {1'b0, seed_region} + 1'b1;

    return {
      column_same & region_same,
      column_above & region_above,
      column_above & region_same,
      column_above & region_below,
      column_same & region_above,
      column_same & region_below,
      column_below & region_above,
      column_below & region_same,
      column_below & region_below
    };
  endfunction

  function automatic logic [POSITION_W-1:0] position_number(input logic [NEIGHBOURS-1:0] bits);
    logic [POSITION_W-1:0] number;
    number = '0;
    for (int position = 0; position < NEIGHBOURS; position++) begin
      if (bits[position]) begin
        number = number | POSITION_W'(position);
      end
    end
    return number;
  endfunction

  function automatic logic [RECORD_INDEX_W-1:0] seed_number(input logic [SEEDS-1:0] one_hot);
    logic [RECORD_INDEX_W-1:0] number;
    number = '0;
    for (int seed = 0; seed < SEEDS; seed++) begin
      if (one_hot[seed]) begin
        number = number | RECORD_INDEX_W'(seed);
      end
    end
    return number;
  endfunction

  // The prefix OR takes log2(SEEDS) levels, where a ripple of ORs would not meet the clock.
  function automatic logic [SEEDS-1:0] lowest_bit(input logic [SEEDS-1:0] request);
    logic [SEEDS-1:0] below;
    below = request << 1;
    for (int span = 1; span < SEEDS; span = span * 2) begin
      below = below | (below << span);
    end
    return request & ~below;
  endfunction

  // protected state
  ownership_t ownership;
  ownership_t ownership_next;
  context_counts_t [CONTEXTS-1:0] counts;
  context_counts_t [CONTEXTS-1:0] counts_next;
  context_flags_t [CONTEXTS-1:0] flags;
  context_flags_t [CONTEXTS-1:0] flags_next;
  logic [CONTEXTS-1:0][FIELD_COUNT_W-1:0] announced;
  logic [CONTEXTS-1:0][FIELD_COUNT_W-1:0] announced_next;
  logic ownership_disagree;
  logic counts_disagree;
  logic flags_disagree;
  logic announced_disagree;

  // context data
  seed_t seed_table[CONTEXTS][CONTEXT_RECORDS]  /* verilator public_flat_rw */;
  logic [WORD_W-1:0] header_word[CONTEXTS];
  logic [WORD_W-1:0] summary_word[CONTEXTS];

  // ownership decode
  logic [CONTEXTS-1:0] context_free;
  logic [CONTEXTS-1:0] context_filling;
  logic [CONTEXTS-1:0] context_complete;
  logic filling;
  logic fill_context;
  logic open_context;
  logic drain_context;

  // fill requests
  logic take;
  logic opening;
  logic in_event;
  logic complete;
  logic record_take;

  // compare stage
  key_t record_key;
  logic [SEEDS-1:0] seed_valid;
  logic [SEEDS-1:0] compare_match;
  logic [SEEDS-1:0][POSITION_W-1:0] compare_position;
  logic [POSITIONS-1:0] ahead_place;
  store_word_t record_word;

  // pick stage registers
  logic pick_valid;
  logic pick_context;
  logic pick_raw;
  key_t pick_key;
  store_word_t pick_word;
  logic [SEEDS-1:0] pick_match;
  logic [SEEDS-1:0][POSITION_W-1:0] pick_position;
  logic follow_same;
  logic follow_neighbour;
  logic [POSITION_W-1:0] follow_position;

  // pick stage
  logic pick_room;
  logic pick_active;
  logic pick_clustered;
  logic forward;
  logic forward_join;
  logic forward_seed;
  logic [SEEDS-1:0] match_now;
  logic [SEEDS-1:0][POSITION_W-1:0] position_now;
  logic [SEEDS-1:0] oldest;
  logic joined;
  logic [SEEDS-1:0] new_seed;
  logic [SEEDS-1:0] seed_select;
  logic [POSITION_W-1:0] member_position;
  logic [POSITION_W-1:0] joined_position;
  seed_t seed_key;

  // write stage registers
  logic write_valid;
  logic write_context;
  logic write_raw;
  logic write_joined;
  logic [SEEDS-1:0] write_seed;
  logic [POSITION_W-1:0] write_position;
  logic [RECORD_INDEX_W-1:0] write_raw_index;
  store_word_t write_word;
  logic [STORE_ADDRESS_W-1:0] write_address;

  // hand-over
  logic handover_take;
  logic [STORE_WORD_W-1:0] store_data;

  // ownership decode
  for (genvar index = 0; index < CONTEXTS; index++) begin : g_state
    assign context_free[index] = ownership.state[index] == CONTEXT_FREE;
    assign context_filling[index] = ownership.state[index] == CONTEXT_FILLING;
    assign context_complete[index] = ownership.state[index] == CONTEXT_COMPLETE;
  end

  assign filling = |context_filling;
  assign fill_context = context_filling[1];
  assign drain_context = ownership.state[1] == CONTEXT_DRAINING;
  assign open_context = context_free[ownership.older] ? ownership.older : !ownership.older;
  assign contexts_empty = &context_free;

  // fill requests
  // Requests of other kinds are taken with no event open and dropped, so a parser out of step
  // cannot stall the link.
  assign fill_bus.ready = (fill_bus.op != FILL_HEADER) || (!filling && |context_free);
  // A context freed at this edge counts as free, so a waiting header leaves the receiver in time
  // to open it in the next cycle and steady streams keep one word per cycle.
  assign fill_bus.header_ready = |context_free || context_bus.done;
  assign take = fill_bus.valid && fill_bus.ready;
  assign opening = take && fill_bus.op == FILL_HEADER;
  assign in_event = opening || filling;
  assign complete = take && in_event && (fill_bus.last || fill_bus.op == FILL_CLOSE);
  assign record_take = take && filling && fill_bus.op == FILL_RECORD;

  // record key
  assign record_key.offset = fill_bus.record.offset;
  assign record_key.column = fill_bus.record.column;
  assign record_key.region = fill_bus.record.record.region;

  // A word that failed its receiver check keeps a failed parity in the store, so the emitter
  // flags it like a store upset.
  assign record_word.uncorrectable = fill_bus.record.uncorrectable;
  assign record_word.column = fill_bus.record.column;
  assign record_word.record = fill_bus.record.record;
  assign record_word.parity = ^{
      fill_bus.record.uncorrectable, fill_bus.record.column, fill_bus.record.record
  } ^ fill_bus.record.error;

  // window compare against every seed
  for (genvar seed = 0; seed < SEEDS; seed++) begin : g_compare
    key_t key;
    logic [NEIGHBOURS-1:0] mask;
    logic [NEIGHBOURS-1:0] place;

    assign key.offset = seed_table[fill_context][seed].offset;
    assign key.column = seed_table[fill_context][seed].column;
    assign key.region = seed_table[fill_context][seed].region;
    assign mask = seed_table[fill_context][seed].mask;
    assign place = NEIGHBOURS'(placement(
        key.column, key.region, record_key.column, record_key.region
    ));
    assign seed_valid[seed] = RECORD_COUNT_W'(seed) < counts[fill_context].seeds;

    assign compare_match[seed] = seed_valid[seed] && key.offset == record_key.offset &&
        |(place & ~mask);
    assign compare_position[seed] = position_number(place);
  end

  // compare against the record one stage ahead, which may become a seed or take a mask bit
  assign ahead_place = placement(
      pick_key.column, pick_key.region, record_key.column, record_key.region
  );

  // pick stage registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= record_take;
    end
  end

  always_ff @(posedge clk) begin
    if (record_take) begin
      pick_context <= fill_context;
      pick_raw <= fill_bus.record.raw;
      pick_key <= record_key;
      pick_word <= record_word;
      pick_match <= compare_match;
      pick_position <= compare_position;
      follow_same <= pick_key.offset == record_key.offset && ahead_place[SEED_POSITION];
      follow_neighbour <= pick_key.offset == record_key.offset && |ahead_place[NEIGHBOURS-1:0];
      follow_position <= position_number(ahead_place[NEIGHBOURS-1:0]);
    end
  end

  // forward the update of the record ahead
  // A record ahead that joined a seed at this position removes that seed from the match, and
  // one that became a seed adds it, with the position found against its key.
  assign pick_room = counts[pick_context].records != RECORDS_FULL;
  assign pick_active = pick_valid && pick_room;
  assign pick_clustered = pick_active && !pick_raw;
  assign forward = write_valid && !write_raw && write_context == pick_context;
  assign forward_join = forward && write_joined && follow_same;
  assign forward_seed = forward && !write_joined && follow_neighbour;

  always_comb begin
    match_now = pick_match;
    position_now = pick_position;
    for (int seed = 0; seed < SEEDS; seed++) begin
      if (write_seed[seed] && forward_join) begin
        match_now[seed] = 1'b0;
      end
      if (write_seed[seed] && forward_seed) begin
        match_now[seed] = 1'b1;
        position_now[seed] = follow_position;
      end
    end
  end

  // oldest match, or a new seed
  assign oldest = lowest_bit(match_now);
  assign joined = |match_now;

  for (genvar seed = 0; seed < SEEDS; seed++) begin : g_new_seed
    assign new_seed[seed] = counts[pick_context].seeds == RECORD_COUNT_W'(seed);
  end

  assign seed_select = joined ? oldest : new_seed;

  always_comb begin
    joined_position = '0;
    for (int seed = 0; seed < SEEDS; seed++) begin
      if (oldest[seed]) begin
        joined_position = joined_position | position_now[seed];
      end
    end
  end

  assign member_position = joined ? joined_position : POSITION_W'(SEED_POSITION);

  assign seed_key.offset = pick_key.offset;
  assign seed_key.column = pick_key.column;
  assign seed_key.region = pick_key.region;
  assign seed_key.mask   = '0;
  assign seed_key.parity = ^{pick_key.offset, pick_key.column, pick_key.region};

  // seed table
  // A member flips the parity together with its one new mask bit, so a key that failed its
  // check keeps failing it. The keys are reset because every compare reads the keys of seeds
  // not yet written, which the seed count masks only after the compare, and a netlist started
  // from X can otherwise carry such a key into a written seed.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seed_table <= '{default: '0};
    end else begin
      for (int index = 0; index < CONTEXTS; index++) begin
        for (int seed = 0; seed < SEEDS; seed++) begin
          if (pick_clustered && pick_context == 1'(index) && seed_select[seed]) begin
            if (joined) begin
              seed_table[index][seed].mask[NEIGHBOUR_W'(position_now[seed])] <= 1'b1;
              seed_table[index][seed].parity <= !seed_table[index][seed].parity;
            end else begin
              seed_table[index][seed] <= seed_key;
            end
          end
        end
      end
    end
  end

  // write stage registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= pick_active;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_active) begin
      write_context <= pick_context;
      write_raw <= pick_raw;
      write_joined <= joined;
      write_seed <= seed_select;
      write_position <= member_position;
      write_raw_index <= RECORD_INDEX_W'(counts[pick_context].raws);
      write_word <= pick_word;
    end
  end

  // context store
  always_comb begin
    if (write_raw) begin
      write_address = raw_address(write_context, write_raw_index);
    end else begin
      write_address = member_address(write_context, seed_number(write_seed), write_position);
    end
  end

  khb_ram_1r1w #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(STORE_WORD_W)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .read_enable(context_bus.store_read),
      .read_address(context_bus.store_address),
      .read_data(store_data),
      .write_enable(write_valid),
      .write_address(write_address),
      .write_data(write_word)
  );

  assign context_bus.store_word = store_word_t'(store_data);

  // seed reads of the drained context
  always_ff @(posedge clk) begin
    if (context_bus.seed_read) begin
      context_bus.seed <= seed_table[drain_context][context_bus.seed_index];
    end
  end

  // header and summary words
  always_ff @(posedge clk) begin
    if (opening) begin
      header_word[open_context]  <= fill_bus.word;
      summary_word[open_context] <= '0;
    end
    if (take && filling && fill_bus.op == FILL_SUMMARY) begin
      summary_word[fill_context] <= fill_bus.word;
    end
  end

  // hand-over
  // A context that completed with its last record is offered once that record has passed the
  // pick stage, so its counts and seed keys are final.
  always_comb begin
    context_bus.handover_context = (&context_complete) ? ownership.older : context_complete[1];
    context_bus.handover_valid = context_complete[context_bus.handover_context] &&
        !(pick_valid && pick_context == context_bus.handover_context);
  end

  assign handover_take = context_bus.handover_valid && context_bus.handover_ready;

  always_comb begin
    logic offered;

    offered = context_bus.handover_context;
    context_bus.descriptor.header = header_word_t'(header_word[offered]);
    context_bus.descriptor.summary = summary_word_t'(summary_word[offered]);
    context_bus.descriptor.summary.record_count = announced[offered];
    context_bus.descriptor.summary_seen = flags[offered].summary_seen;
    context_bus.descriptor.error = flags[offered].error;
    context_bus.descriptor.overflow = flags[offered].overflow;
    context_bus.descriptor.records = counts[offered].records;
    context_bus.descriptor.seeds = counts[offered].seeds;
    context_bus.descriptor.raws = counts[offered].raws;
  end

  // context ownership
  always_comb begin
    ownership_next = ownership;
    if (opening) begin
      ownership_next.older = !open_context;
    end
    for (int index = 0; index < CONTEXTS; index++) begin
      unique case (ownership.state[index])
        CONTEXT_FREE: begin
          if (opening && open_context == 1'(index)) begin
            ownership_next.state[index] = complete ? CONTEXT_COMPLETE : CONTEXT_FILLING;
          end
        end
        CONTEXT_FILLING: begin
          if (complete) begin
            ownership_next.state[index] = CONTEXT_COMPLETE;
          end
        end
        CONTEXT_COMPLETE: begin
          if (handover_take && context_bus.handover_context == 1'(index)) begin
            ownership_next.state[index] = CONTEXT_DRAINING;
          end
        end
        CONTEXT_DRAINING: begin
          if (context_bus.done) begin
            ownership_next.state[index] = CONTEXT_FREE;
          end
        end
      endcase
    end
  end

  khb_tmr_reg #(
      .WIDTH($bits(ownership_t)),
      .TRIPLICATE(TRIPLICATE)
  ) u_ownership (
      .clk(clk),
      .rst_n(rst_n),
      .next(ownership_next),
      .value(ownership),
      .disagree(ownership_disagree)
  );

  // record counts
  always_comb begin
    counts_next = counts;
    for (int index = 0; index < CONTEXTS; index++) begin
      if (opening && open_context == 1'(index)) begin
        counts_next[index] = '0;
      end else if (pick_active && pick_context == 1'(index)) begin
        counts_next[index].records = counts[index].records + 1'b1;
        counts_next[index].seeds = counts[index].seeds + RECORD_COUNT_W'(pick_clustered && !joined);
        counts_next[index].raws = counts[index].raws + RECORD_COUNT_W'(pick_raw);
      end
    end
  end

  khb_tmr_reg #(
      .WIDTH($bits(counts)),
      .TRIPLICATE(TRIPLICATE)
  ) u_counts (
      .clk(clk),
      .rst_n(rst_n),
      .next(counts_next),
      .value(counts),
      .disagree(counts_disagree)
  );

  // event flags
  always_comb begin
    flags_next = flags;
    for (int index = 0; index < CONTEXTS; index++) begin
      if (opening && open_context == 1'(index)) begin
        flags_next[index].summary_seen = 1'b0;
        flags_next[index].error = fill_bus.error;
        flags_next[index].overflow = complete && fill_bus.overflow;
      end else if (take && filling && fill_context == 1'(index)) begin
        if (fill_bus.op == FILL_SUMMARY) begin
          flags_next[index].summary_seen = 1'b1;
        end
        if (fill_bus.error) begin
          flags_next[index].error = 1'b1;
        end
        if (complete) begin
          flags_next[index].overflow = fill_bus.overflow;
        end
      end
    end
  end

  khb_tmr_reg #(
      .WIDTH($bits(flags)),
      .TRIPLICATE(TRIPLICATE)
  ) u_flags (
      .clk(clk),
      .rst_n(rst_n),
      .next(flags_next),
      .value(flags),
      .disagree(flags_disagree)
  );

  // announced counts
  // The count of a held summary word is single, so the context keeps the voted count that came
  // with it and hands over that one.
  always_comb begin
    // only the count of the summary word is read
    /* verilator lint_off UNUSEDSIGNAL */
    summary_word_t summary;
    /* verilator lint_on UNUSEDSIGNAL */

    summary = fill_bus.word;
    announced_next = announced;
    for (int index = 0; index < CONTEXTS; index++) begin
      if (opening && open_context == 1'(index)) begin
        announced_next[index] = '0;
      end else if (take && filling && fill_context == 1'(index) && fill_bus.op == FILL_SUMMARY) begin
        announced_next[index] = summary.record_count;
      end
    end
  end

  khb_tmr_reg #(
      .WIDTH($bits(announced)),
      .TRIPLICATE(TRIPLICATE)
  ) u_announced (
      .clk(clk),
      .rst_n(rst_n),
      .next(announced_next),
      .value(announced),
      .disagree(announced_disagree)
  );

  assign vote_disagree = ownership_disagree || counts_disagree || flags_disagree ||
      announced_disagree;

endmodule
