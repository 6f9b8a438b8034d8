module khb_cluster_emitter
  import khb_pkg::*;
  import khb_cluster_pkg::*;
#(
    parameter bit TRIPLICATE = 1'b1
) (
    input logic clk,
    input logic rst_n,

    khb_cluster_context_if.emitter context_bus,
    khb_cluster_overflow_if.emitter overflow_bus,
    khb_cluster_field_if.source field_bus,

    output logic idle,

    // counter pulses
    output logic cluster_field,
    output logic raw_field,
    output logic empty_field,
    output logic parity_error,
    output logic seed_parity_error,
    output logic vote_disagree
);

  localparam int OUTPUT_DEPTH = 3;
  localparam int OUTPUT_INDEX_W = $clog2(OUTPUT_DEPTH);
  localparam int OUTPUT_COUNT_W = $clog2(OUTPUT_DEPTH + 1);
  localparam int NEIGHBOUR_W = $clog2(NEIGHBOURS);
  localparam int TOT_FIELD_W = TOT_COUNT * TOT_W;
  localparam int HIT_COUNT_W = $clog2(HIT_MAP_W + 1);

  typedef enum logic [1:0] {
    PHASE_IDLE    = 2'd0,
    PHASE_SUMMARY = 2'd1,
    PHASE_WALK    = 2'd2,
    PHASE_DRAIN   = 2'd3
  } phase_e;

  typedef struct packed {
    phase_e phase;
    logic context_index;
    logic reading;
    logic overflow_open;
    logic in_members;
    logic fresh;
    logic [NEIGHBOURS-1:0] remaining;
    logic [RECORD_INDEX_W-1:0] seed_current;
    logic [RECORD_COUNT_W-1:0] seed_next;
    logic [RECORD_COUNT_W-1:0] raw_next;
  } walk_t;

  typedef struct packed {
    logic [FIELD_COUNT_W-1:0]  announced;
    logic [FIELD_COUNT_W-1:0]  sent;
    logic [FIELD_COUNT_W-1:0]  context_fields;
    logic [RECORD_COUNT_W-1:0] records;
    logic [RECORD_COUNT_W-1:0] seeds;
    logic [RECORD_COUNT_W-1:0] raws;
  } tally_t;

  typedef enum logic [2:0] {
    ITEM_HEAD     = 3'd0,
    ITEM_MEMBER   = 3'd1,
    ITEM_RAW      = 3'd2,
    ITEM_OVERFLOW = 3'd3,
    ITEM_EMPTY    = 3'd4
  } item_e;

  typedef struct packed {
    logic valid;
    item_e item;
    logic last;
    logic error;
    logic [NEIGHBOUR_W-1:0] position;
  } stage_t;

  typedef struct packed {
    logic [OUTPUT_INDEX_W-1:0] write_index;
    logic [OUTPUT_INDEX_W-1:0] read_index;
    logic [OUTPUT_COUNT_W-1:0] count;
  } queue_t;

  // framing of a queued item, kept apart from its data so that it can be triplicated
  typedef struct packed {
    logic whole;
    logic last;
    logic [FIELD_LENGTH_W-1:0] length;
    word_type_e word_type;
    logic [FIELD_COUNT_W-1:0] record_count;
  } frame_t;

  typedef struct packed {
    logic whole;
    logic last;
    logic [FIELD_LENGTH_W-1:0] length;
    word_type_e word_type;
    logic [FIELD_COUNT_W-1:0] record_count;
    logic [PAYLOAD_W-1:0] data;
  } entry_t;

  function automatic logic [NEIGHBOUR_W-1:0] lowest_position(input logic [NEIGHBOURS-1:0] mask);
    logic [NEIGHBOUR_W-1:0] position;
    position = '0;
    for (int bit_index = NEIGHBOURS - 1; bit_index >= 0; bit_index--) begin
      if (mask[bit_index]) begin
        position = NEIGHBOUR_W'(bit_index);
      end
    end
    return position;
  endfunction

  function automatic logic [HIT_COUNT_W-1:0] hit_count(input logic [HIT_MAP_W-1:0] hit_map);
    logic [HIT_COUNT_W-1:0] count;
    count = '0;
    for (int pixel = 0; pixel < HIT_MAP_W; pixel++) begin
      count = count + HIT_COUNT_W'(hit_map[pixel]);
    end
    return count;
  endfunction

  // ToT values of the hit pixels, lowest pixel in the low bits
  function automatic logic [TOT_FIELD_W-1:0] hit_tots(input logic [HIT_MAP_W-1:0] hit_map,
                                                      input logic [TOT_COUNT-1:0][TOT_W-1:0] tot);
    logic [TOT_FIELD_W-1:0] tots;
    logic [HIT_COUNT_W-1:0] place;
    tots  = '0;
    place = '0;
    for (int pixel = 0; pixel < TOT_COUNT; pixel++) begin
      if (hit_map[pixel]) begin
        tots  = tots | (TOT_FIELD_W'(tot[pixel]) << (TOT_W * place));
        place = place + 1'b1;
      end
    end
    return tots;
  endfunction

  // The extra top bit keeps a step below column or region 0 from matching a real position.
  function automatic logic misplaced(
      input logic [COLUMN_W-1:0] seed_column, input logic [REGION_W-1:0] seed_region,
      input logic [COLUMN_W-1:0] column, input logic [REGION_W-1:0] region,
      input logic [NEIGHBOUR_W-1:0] position);
    logic [COLUMN_W:0] expected_column;
    logic [REGION_W:0] expected_region;
    expected_column = {1'b0, seed_column};
    expected_region = {1'b0, seed_region};
    if (COLUMN_BELOW_POSITIONS[position]) begin
      expected_column = expected_column - 1'b1;
    end else if (COLUMN_ABOVE_POSITIONS[position]) begin
      expected_column = expected_column + 1'b1;
    end
    if (REGION_BELOW_POSITIONS[position]) begin
      expected_region = expected_region - 1'b1;
    end else if (REGION_ABOVE_POSITIONS[position]) begin
      expected_region = expected_region + 1'b1;
    end
    return expected_column != {1'b0, column} || expected_region != {1'b0, region};
  endfunction

  function automatic entry_t head_entry(
      input logic error, input logic [OFFSET_W-1:0] offset, input logic [COLUMN_W-1:0] column,
      input logic [REGION_W-1:0] region, input logic [NEIGHBOURS-1:0] mask,
      input logic [HIT_MAP_W-1:0] hit_map, input logic [TOT_COUNT-1:0][TOT_W-1:0] tot);
    head_field_t head;
    entry_t entry;
    head.kind = FIELD_HEAD;
    head.error = error;
    head.offset = offset;
    head.column = column;
    head.region = region;
    head.mask = mask;
    head.hit_map = hit_map;
    entry.whole = 1'b0;
    entry.last = 1'b0;
    entry.length = FIELD_LENGTH_W'(HEAD_FIELD_W) + FIELD_LENGTH_W'(TOT_W * hit_count(hit_map));
    entry.word_type = WORD_RECORD;
    entry.record_count = '0;
    entry.data = PAYLOAD_W'({hit_tots(hit_map, tot), head});
    return entry;
  endfunction

  function automatic entry_t raw_entry(input logic error, input logic uncorrectable,
                                       input logic [COLUMN_W-1:0] column, input record_t record);
    raw_field_t raw;
    entry_t entry;
    raw.kind = FIELD_RAW;
    raw.error = error;
    raw.uncorrectable = uncorrectable;
    raw.column = column;
    raw.record = record;
    entry.whole = 1'b0;
    entry.last = 1'b0;
    entry.length = FIELD_LENGTH_W'(RAW_FIELD_W);
    entry.word_type = WORD_RECORD;
    entry.record_count = '0;
    entry.data = PAYLOAD_W'(raw);
    return entry;
  endfunction

  // the data of an entry goes to the single storage
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic frame_t frame_of(input entry_t entry);
    frame_t frame;
    frame.whole = entry.whole;
    frame.last = entry.last;
    frame.length = entry.length;
    frame.word_type = entry.word_type;
    frame.record_count = entry.record_count;
    return frame;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [OUTPUT_INDEX_W-1:0] step(input logic [OUTPUT_INDEX_W-1:0] index);
    return (index == OUTPUT_INDEX_W'(OUTPUT_DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  // protected state
  walk_t walk;
  walk_t walk_next;
  tally_t tally;
  tally_t tally_next;
  stage_t stage;
  stage_t stage_next;
  queue_t queue;
  queue_t queue_next;
  frame_t [OUTPUT_DEPTH-1:0] frames;
  frame_t [OUTPUT_DEPTH-1:0] frames_next;
  logic walk_disagree;
  logic tally_disagree;
  logic stage_disagree;
  logic queue_disagree;
  logic frames_disagree;

  // event and field data
  logic [PAYLOAD_W-1:0] summary_word;
  summary_word_t summary_formed;
  cluster_record_t stage_record;
  logic [COLUMN_W-1:0] seed_column;
  logic [REGION_W-1:0] seed_region;
  logic [PAYLOAD_W-1:0] storage[OUTPUT_DEPTH];
  entry_t stage_entry;
  entry_t direct_entry;
  frame_t frame_out;

  // walk
  logic [NEIGHBOURS-1:0] remaining_now;
  logic member_left;
  logic seed_left;
  logic raw_left;
  logic context_left;
  logic count_reached;
  logic [OUTPUT_COUNT_W:0] occupied;
  logic room_one;
  logic room_two;
  logic handover_take;
  logic push_direct;
  logic issue;
  logic issue_last;
  logic last_read;
  logic [FIELD_COUNT_W-1:0] sent_after;
  logic [FIELD_COUNT_W-1:0] announced_next;

  // field formation
  logic seed_failed;
  logic word_failed;
  logic stage_failed;
  logic push_stage;
  logic [OUTPUT_INDEX_W-1:0] direct_place;
  logic pop;

  // walk state
  assign remaining_now = walk.fresh ? context_bus.seed.mask : walk.remaining;

  // Once the context is released nothing more is read from it, even if an upset mask promises
  // more members than the context holds records.
  assign member_left = walk.reading && walk.in_members && remaining_now != '0;
  assign seed_left = walk.reading && walk.seed_next < tally.seeds;
  assign raw_left = walk.reading && walk.raw_next < tally.raws;
  assign context_left = member_left || seed_left || raw_left;
  assign count_reached = tally.sent == tally.announced;
  assign sent_after = tally.sent + 1'b1;

  // A field issued now is pushed one cycle later, so the field in flight counts as occupied.
  assign occupied = (OUTPUT_COUNT_W + 1)'(queue.count) + (OUTPUT_COUNT_W + 1)'(stage.valid);
  assign room_one = occupied < (OUTPUT_COUNT_W + 1)'(OUTPUT_DEPTH);
  assign room_two = occupied < (OUTPUT_COUNT_W + 1)'(OUTPUT_DEPTH - 1);

  assign context_bus.handover_ready = walk.phase == PHASE_IDLE && room_one;
  assign handover_take = context_bus.handover_valid && context_bus.handover_ready;

  // summary as it leaves
  assign announced_next = context_bus.descriptor.summary_seen ?
      context_bus.descriptor.summary.record_count : '0;

  always_comb begin
    if (context_bus.descriptor.summary_seen) begin
      summary_formed = context_bus.descriptor.summary;
      summary_formed[SUMMARY_ERROR_BIT] = context_bus.descriptor.error;
    end else begin
      summary_formed = '0;
      summary_formed.tag = context_bus.descriptor.header.tag;
      summary_formed[SUMMARY_ERROR_BIT] = 1'b1;
    end
    summary_formed[SUMMARY_COMPRESSED_BIT] = 1'b1;
  end

  // The queue takes a word's type from its item, so only the data bits of the summary are held.
  always_ff @(posedge clk) begin
    if (handover_take) begin
      summary_word <= PAYLOAD_W'(summary_formed);
    end
  end

  logic unused_types;
  assign unused_types = ^{summary_formed.word_type, context_bus.descriptor.header.word_type};

  // walk
  always_comb begin
    walk_next = walk;
    tally_next = tally;
    stage_next = '0;
    push_direct = 1'b0;
    direct_entry = '0;
    direct_entry.whole = 1'b1;
    direct_entry.word_type = WORD_SUMMARY;
    direct_entry.record_count = tally.announced;
    direct_entry.data = summary_word;
    issue = 1'b0;
    issue_last = 1'b0;
    last_read = 1'b0;
    context_bus.seed_read = 1'b0;
    context_bus.seed_index = RECORD_INDEX_W'(walk.seed_next);
    context_bus.store_read = 1'b0;
    context_bus.store_address = raw_address(walk.context_index, RECORD_INDEX_W'(walk.raw_next));
    overflow_bus.ready = 1'b0;

    // the mask of a seed read in the last cycle is taken whether or not the walk moves
    walk_next.fresh = 1'b0;
    walk_next.remaining = remaining_now;

    unique case (walk.phase)
      PHASE_IDLE: begin
        if (handover_take) begin
          push_direct = 1'b1;
          direct_entry.word_type = WORD_HEADER;
          direct_entry.record_count = '0;
          direct_entry.data = PAYLOAD_W'(context_bus.descriptor.header);
          walk_next = '{
              phase: PHASE_SUMMARY,
              context_index: context_bus.handover_context,
              reading: 1'b1,
              overflow_open: context_bus.descriptor.overflow,
              in_members: 1'b0,
              fresh: 1'b0,
              remaining: '0,
              seed_current: '0,
              seed_next: '0,
              raw_next: '0
          };
          tally_next = '{
              announced: announced_next,
              sent: '0,
              context_fields: '0,
              records: context_bus.descriptor.records,
              seeds: context_bus.descriptor.seeds,
              raws: context_bus.descriptor.raws
          };
        end
      end

      PHASE_DRAIN: begin
        overflow_bus.ready = 1'b1;
        if (overflow_bus.valid && overflow_bus.close) begin
          walk_next.phase = PHASE_IDLE;
          walk_next.overflow_open = 1'b0;
        end
      end

      default: begin
        if (walk.phase == PHASE_SUMMARY ? room_two : room_one) begin
          if (walk.phase == PHASE_SUMMARY) begin
            push_direct = 1'b1;
            walk_next.phase = PHASE_WALK;
          end

          // next field, cut at the announced count
          if (count_reached) begin
            walk_next.phase = walk.overflow_open ? PHASE_DRAIN : PHASE_IDLE;
          end else if (member_left) begin
            issue = 1'b1;
            stage_next.item = ITEM_MEMBER;
            stage_next.position = lowest_position(remaining_now);
            context_bus.store_read = 1'b1;
            context_bus.store_address = member_address(walk.context_index, walk.seed_current,
                                                       POSITION_W'(stage_next.position));
            walk_next.remaining = remaining_now & (remaining_now - 1'b1);
            tally_next.context_fields = tally.context_fields + 1'b1;
          end else if (seed_left) begin
            issue = 1'b1;
            stage_next.item = ITEM_HEAD;
            context_bus.seed_read = 1'b1;
            context_bus.store_read = 1'b1;
            context_bus.store_address = member_address(
                walk.context_index, RECORD_INDEX_W'(walk.seed_next), POSITION_W'(SEED_POSITION));
            walk_next.seed_current = RECORD_INDEX_W'(walk.seed_next);
            walk_next.seed_next = walk.seed_next + 1'b1;
            walk_next.in_members = 1'b1;
            walk_next.fresh = 1'b1;
            tally_next.context_fields = tally.context_fields + 1'b1;
          end else if (raw_left) begin
            issue = 1'b1;
            stage_next.item = ITEM_RAW;
            context_bus.store_read = 1'b1;
            walk_next.raw_next = walk.raw_next + 1'b1;
            walk_next.in_members = 1'b0;
            tally_next.context_fields = tally.context_fields + 1'b1;
          end else if (walk.overflow_open) begin
            walk_next.in_members = 1'b0;
            overflow_bus.ready   = 1'b1;
            if (overflow_bus.valid && overflow_bus.close) begin
              walk_next.overflow_open = 1'b0;
            end else if (overflow_bus.valid) begin
              issue = 1'b1;
              stage_next.item = ITEM_OVERFLOW;
            end
          end else begin
            // An empty field stands for a record of the context that was never sent while the
            // context holds more records than fields sent from it.
            issue = 1'b1;
            stage_next.item = ITEM_EMPTY;
            stage_next.error = tally.context_fields < FIELD_COUNT_W'(tally.records);
            walk_next.in_members = 1'b0;
            if (stage_next.error) begin
              tally_next.context_fields = tally.context_fields + 1'b1;
            end
          end

          // the read that reaches the context's record count is its last
          last_read = context_bus.store_read &&
              tally.context_fields + 1'b1 >= FIELD_COUNT_W'(tally.records);

          if (issue) begin
            issue_last = sent_after == tally.announced;
            stage_next.valid = 1'b1;
            stage_next.last = issue_last;
            tally_next.sent = sent_after;
            if (issue_last) begin
              walk_next.phase = walk_next.overflow_open ? PHASE_DRAIN : PHASE_IDLE;
            end
          end
        end
      end
    endcase

    // The finder may reuse the context from the next cycle on, which is safe because a read
    // issued now has already taken its data at this edge.
    context_bus.done = walk.reading && (last_read || count_reached || !context_left);
    if (context_bus.done && !handover_take) begin
      walk_next.reading = 1'b0;
    end
  end

  khb_tmr_reg #(
      .WIDTH($bits(walk_t)),
      .TRIPLICATE(TRIPLICATE)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .next(walk_next),
      .value(walk),
      .disagree(walk_disagree)
  );

  khb_tmr_reg #(
      .WIDTH($bits(tally_t)),
      .TRIPLICATE(TRIPLICATE)
  ) u_tally (
      .clk(clk),
      .rst_n(rst_n),
      .next(tally_next),
      .value(tally),
      .disagree(tally_disagree)
  );

  khb_tmr_reg #(
      .WIDTH($bits(stage_t)),
      .TRIPLICATE(TRIPLICATE)
  ) u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .next(stage_next),
      .value(stage),
      .disagree(stage_disagree)
  );

  // The record and seed position below are reset although every read follows a write, because
  // a netlist started from X otherwise carries their X through the merged field multiplexers.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_record <= '0;
    end else if (issue && stage_next.item == ITEM_OVERFLOW) begin
      stage_record <= overflow_bus.record;
    end
  end

  // field formation
  assign seed_failed = ^context_bus.seed;
  assign word_failed = ^context_bus.store_word;
  assign push_stage  = stage.valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seed_column <= '0;
      seed_region <= '0;
    end else if (stage.valid && stage.item == ITEM_HEAD) begin
      seed_column <= context_bus.seed.column;
      seed_region <= context_bus.seed.region;
    end
  end

  always_comb begin
    member_field_t member;
    empty_field_t empty;
    record_t record;

    record = context_bus.store_word.record;
    member.kind = FIELD_MEMBER;
    member.error = word_failed || misplaced(seed_column, seed_region, context_bus.store_word.column,
                                            record.region, stage.position);
    member.hit_map = record.hit_map;
    empty.kind = FIELD_EMPTY;
    empty.error = stage.error;
    stage_failed = 1'b0;

    unique case (stage.item)
      ITEM_HEAD: begin
        stage_failed = seed_failed || word_failed;
        stage_entry = head_entry(
          stage_failed,
          context_bus.seed.offset,
          context_bus.seed.column,
          context_bus.seed.region,
          context_bus.seed.mask,
          record.hit_map,
          record.tot
        );
      end
      ITEM_MEMBER: begin
        stage_failed = word_failed;
        stage_entry = '0;
        stage_entry.length = FIELD_LENGTH_W'(MEMBER_FIELD_W) +
            FIELD_LENGTH_W'(TOT_W * hit_count(record.hit_map));
        stage_entry.data = PAYLOAD_W'({hit_tots(record.hit_map, record.tot), member});
      end
      ITEM_RAW: begin
        stage_failed = word_failed;
        stage_entry = raw_entry(word_failed, context_bus.store_word.uncorrectable,
                                context_bus.store_word.column, record);
      end
      ITEM_OVERFLOW: begin
        if (stage_record.raw) begin
          stage_entry = raw_entry(stage_record.error, stage_record.uncorrectable,
                                  stage_record.column, stage_record.record);
        end else begin
          stage_entry = head_entry(
            stage_record.error,
            stage_record.offset,
            stage_record.column,
            stage_record.record.region,
            '0,
            stage_record.record.hit_map,
            stage_record.record.tot
          );
        end
      end
      default: begin
        stage_entry = '0;
        stage_entry.length = FIELD_LENGTH_W'(EMPTY_FIELD_W);
        stage_entry.data = PAYLOAD_W'(empty);
      end
    endcase
    stage_entry.last = stage.last;
  end

  // output queue
  assign pop = field_bus.valid && field_bus.ready;

  always_comb begin
    queue_next = queue;
    queue_next.count = queue.count + OUTPUT_COUNT_W'(push_stage) + OUTPUT_COUNT_W'(push_direct) -
        OUTPUT_COUNT_W'(pop);
    if (push_stage && push_direct) begin
      queue_next.write_index = step(step(queue.write_index));
    end else if (push_stage || push_direct) begin
      queue_next.write_index = step(queue.write_index);
    end
    if (pop) begin
      queue_next.read_index = step(queue.read_index);
    end
  end

  khb_tmr_reg #(
      .WIDTH($bits(queue_t)),
      .TRIPLICATE(TRIPLICATE)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .next(queue_next),
      .value(queue),
      .disagree(queue_disagree)
  );

  // A field whose read was issued before a hand-over lands in the same cycle as the new header,
  // and goes first.
  assign direct_place = push_stage ? step(queue.write_index) : queue.write_index;

  always_comb begin
    frames_next = frames;
    if (push_stage) begin
      frames_next[queue.write_index] = frame_of(stage_entry);
    end
    if (push_direct) begin
      frames_next[direct_place] = frame_of(direct_entry);
    end
  end

  khb_tmr_reg #(
      .WIDTH($bits(frames)),
      .TRIPLICATE(TRIPLICATE)
  ) u_frames (
      .clk(clk),
      .rst_n(rst_n),
      .next(frames_next),
      .value(frames),
      .disagree(frames_disagree)
  );

  always_ff @(posedge clk) begin
    if (push_stage) begin
      storage[queue.write_index] <= stage_entry.data;
    end
    if (push_direct) begin
      storage[direct_place] <= direct_entry.data;
    end
  end

  // voted framing over the single data
  assign frame_out = frames[queue.read_index];

  assign field_bus.data = framed_word(
      frame_out.word_type, frame_out.record_count, storage[queue.read_index]
  );

  assign field_bus.valid = queue.count != '0;
  assign field_bus.whole = frame_out.whole;
  assign field_bus.last = frame_out.last;
  assign field_bus.length = frame_out.length;

  assign idle = walk.phase == PHASE_IDLE && !walk.reading && !stage.valid && queue.count == '0;
  assign vote_disagree = walk_disagree || tally_disagree || stage_disagree || queue_disagree ||
      frames_disagree;

  // counter pulses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cluster_field <= 1'b0;
      raw_field <= 1'b0;
      empty_field <= 1'b0;
      parity_error <= 1'b0;
      seed_parity_error <= 1'b0;
    end else begin
      cluster_field <= push_stage && (stage.item == ITEM_HEAD ||
          (stage.item == ITEM_OVERFLOW && !stage_record.raw));
      raw_field <= push_stage && (stage.item == ITEM_RAW ||
          (stage.item == ITEM_OVERFLOW && stage_record.raw));
      empty_field <= push_stage && stage.item == ITEM_EMPTY;
      parity_error <= push_stage && stage_failed && (stage.item != ITEM_HEAD || word_failed);
      seed_parity_error <= push_stage && stage.item == ITEM_HEAD && seed_failed;
    end
  end

endmodule
