package khb_cluster_pkg;

  import khb_pkg::*;

  // context and receiver sizes
`ifdef KHB_CLUSTER_PROOF_SIZE
  localparam int CONTEXT_RECORDS = 4;
  localparam int RX_DEPTH = 2;
`elsif KHB_CLUSTER_LAYOUT_SIZE
  // Only the layout sets this, because the block at full size is past the flow's cell budget.
  localparam int CONTEXT_RECORDS = 32;
  localparam int RX_DEPTH = OUTPUT_CREDITS;
`else
  localparam int CONTEXT_RECORDS = 64;
  localparam int RX_DEPTH = OUTPUT_CREDITS;
`endif
  localparam int CONTEXTS = 2;
  localparam int RX_INDEX_W = $clog2(RX_DEPTH);
  localparam int RX_COUNT_W = $clog2(RX_DEPTH + 1);
  localparam int RECORD_INDEX_W = $clog2(CONTEXT_RECORDS);
  localparam int RECORD_COUNT_W = $clog2(CONTEXT_RECORDS + 1);

  // neighbour positions around a seed, in mask order
  // bit 0 (-1,-1), 1 (-1,0), 2 (-1,+1), 3 (0,-1), 4 (0,+1), 5 (+1,-1), 6 (+1,0), 7 (+1,+1)
  // as (column - seed column, region - seed region)
  localparam int NEIGHBOURS = 8;
  localparam int POSITIONS = NEIGHBOURS + 1;
  localparam int SEED_POSITION = NEIGHBOURS;

  // neighbour positions by side of the seed, counted from column - 1 and region - 1, region first
  localparam logic [NEIGHBOURS-1:0] COLUMN_BELOW_POSITIONS = 8'b0000_0111;
  localparam logic [NEIGHBOURS-1:0] COLUMN_ABOVE_POSITIONS = 8'b1110_0000;
  localparam logic [NEIGHBOURS-1:0] REGION_BELOW_POSITIONS = 8'b0010_1001;
  localparam logic [NEIGHBOURS-1:0] REGION_ABOVE_POSITIONS = 8'b1001_0100;
  localparam int POSITION_W = $clog2(POSITIONS);

  // context store: the seed's own record and its members at seed * 9 + position, raw records
  // after the last seed
  localparam int RAW_BASE = CONTEXT_RECORDS * POSITIONS;
  localparam int CONTEXT_SLOTS = RAW_BASE + CONTEXT_RECORDS;
  localparam int STORE_DEPTH = CONTEXTS * CONTEXT_SLOTS;
  localparam int STORE_ADDRESS_W = $clog2(STORE_DEPTH);

  // fields and payload words
  localparam int OFFSET_W = WINDOW_W;
  localparam int FIELD_COUNT_W = EVENT_COUNT_W;
  localparam int PAYLOAD_W = WORD_W - WORD_TYPE_W;
  localparam int PAYLOAD_BIT_W = $clog2(PAYLOAD_W);
  localparam int FIELD_MAX_W = 48;
  localparam int FIELD_LENGTH_W = $clog2(FIELD_MAX_W + 1);
  localparam int KIND_W = 2;

  typedef enum logic [KIND_W-1:0] {
    FIELD_EMPTY  = 2'd0,
    FIELD_HEAD   = 2'd1,
    FIELD_MEMBER = 2'd2,
    FIELD_RAW    = 2'd3
  } field_kind_e;

  // Fields are written into the payload bit stream from their bit 0 upward, so the last member
  // of each struct below is the first bit on the link. The ToT values of the hit pixels follow
  // the head and member structs, four bits each, lowest pixel first.
  typedef struct packed {
    logic [HIT_MAP_W-1:0] hit_map;
    logic [NEIGHBOURS-1:0] mask;
    logic [REGION_W-1:0] region;
    logic [COLUMN_W-1:0] column;
    logic [OFFSET_W-1:0] offset;
    logic error;
    field_kind_e kind;
  } head_field_t;

  typedef struct packed {
    logic [HIT_MAP_W-1:0] hit_map;
    logic error;
    field_kind_e kind;
  } member_field_t;

  typedef struct packed {
    record_t record;
    logic [COLUMN_W-1:0] column;
    logic uncorrectable;
    logic error;
    field_kind_e kind;
  } raw_field_t;

  typedef struct packed {
    logic error;
    field_kind_e kind;
  } empty_field_t;

  localparam int HEAD_FIELD_W = $bits(head_field_t);
  localparam int MEMBER_FIELD_W = $bits(member_field_t);
  localparam int RAW_FIELD_W = $bits(raw_field_t);
  localparam int EMPTY_FIELD_W = $bits(empty_field_t);

  // reserved summary bits that the compressor sets
  localparam int SUMMARY_COMPRESSED_BIT = 50;
  localparam int SUMMARY_ERROR_BIT = 49;

  // record as the parser passes it on
  typedef struct packed {
    logic error;
    logic raw;
    logic [OFFSET_W-1:0] offset;
    logic uncorrectable;
    logic [COLUMN_W-1:0] column;
    record_t record;
  } cluster_record_t;

  // parser requests to the finder
  typedef enum logic [1:0] {
    FILL_HEADER  = 2'd0,
    FILL_SUMMARY = 2'd1,
    FILL_RECORD  = 2'd2,
    FILL_CLOSE   = 2'd3
  } fill_op_e;

  // seed key and mask of one seed, with even parity over the other fields
  typedef struct packed {
    logic parity;
    logic [OFFSET_W-1:0] offset;
    logic [COLUMN_W-1:0] column;
    logic [REGION_W-1:0] region;
    logic [NEIGHBOURS-1:0] mask;
  } seed_t;

  // context store word, with even parity over the other fields
  typedef struct packed {
    logic parity;
    logic uncorrectable;
    logic [COLUMN_W-1:0] column;
    record_t record;
  } store_word_t;

  localparam int STORE_WORD_W = $bits(store_word_t);

  // a filled context as it passes to the emitter
  typedef struct packed {
    header_word_t header;
    summary_word_t summary;
    logic summary_seen;
    logic error;
    logic overflow;
    logic [RECORD_COUNT_W-1:0] records;
    logic [RECORD_COUNT_W-1:0] seeds;
    logic [RECORD_COUNT_W-1:0] raws;
  } context_t;

  // one bit per event, each counted once
  typedef struct packed {
    logic event_sent;
    logic record_in;
    logic cluster_field;
    logic raw_field;
    logic overflow_record;
    logic empty_field;
    logic payload_word;
    // parser (event channel) and receiver (service channel)
    logic [1:0] format_error;
    logic overflow_error;
    // parser, receiver (service channel), emitter and emitter seed keys
    logic [3:0] parity_error;
    // event and service channel
    logic [1:0] credit_error;
    logic vote_disagree;
  } cluster_counts_t;

  function automatic logic [STORE_ADDRESS_W-1:0] member_address(
      input logic context_index, input logic [RECORD_INDEX_W-1:0] seed,
      input logic [POSITION_W-1:0] position);
    return STORE_ADDRESS_W'(context_index ? CONTEXT_SLOTS : 0) +
        STORE_ADDRESS_W'(seed) * STORE_ADDRESS_W'(POSITIONS) + STORE_ADDRESS_W'(position);
  endfunction

  function automatic logic [STORE_ADDRESS_W-1:0] raw_address(input logic context_index,
                                                             input logic [RECORD_INDEX_W-1:0] raw);
    return STORE_ADDRESS_W'(context_index ? CONTEXT_SLOTS : 0) + STORE_ADDRESS_W'(RAW_BASE) +
        STORE_ADDRESS_W'(raw);
  endfunction

  // word of the output queues from its voted type and count and its single data bits
  function automatic logic [WORD_W-1:0] framed_word(input word_type_e word_type,
                                                    input logic [FIELD_COUNT_W-1:0] record_count,
                                                    input logic [PAYLOAD_W-1:0] data);
    summary_word_t word;
    word = {word_type, data};
    if (word_type == WORD_SUMMARY) begin
      word.record_count = record_count;
    end
    return word;
  endfunction

endpackage
