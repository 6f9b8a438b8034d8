package khb_pkg;

  // block sizes
`ifdef KHB_PROOF_SIZE
  // formal harness size, with the reserves of all columns still equal to one bank
  localparam int NUM_BANKS = 2;
  localparam int BANK_DEPTH = 16;
  localparam int NUM_SLOTS = 32;
  localparam int RESERVE = 1;
  localparam int LATENCY_MAX = 20;
  localparam int LATENCY_RESET = 8;
`else
  localparam int NUM_BANKS = 4;
  localparam int BANK_DEPTH = 1024;
  localparam int NUM_SLOTS = 512;
  localparam int RESERVE = 64;
  localparam int LATENCY_MAX = 500;
  localparam int LATENCY_RESET = 100;
`endif

  localparam int NUM_COLUMNS = 16;
  localparam int COLUMN_W = $clog2(NUM_COLUMNS);
  localparam int BANK_W = $clog2(NUM_BANKS);
  localparam int ENTRY_W = $clog2(BANK_DEPTH);
  localparam int TOTAL_ENTRIES = NUM_BANKS * BANK_DEPTH;
  localparam int CROSSING_W = $clog2(NUM_SLOTS);
`ifdef KHB_LAYOUT_SIZE
  // Only the matcher layout sets this. The event buffer and run descriptor sizes stay, so
  // their wrappers map onto the same macros as in the full block.
  localparam int TRIGGER_DEPTH = 8;
`elsif KHB_PROOF_SIZE
  localparam int TRIGGER_DEPTH = 4;
`else
  localparam int TRIGGER_DEPTH = 32;
`endif
  localparam int TRIGGER_INDEX_W = $clog2(TRIGGER_DEPTH);
  localparam int EVENT_BUFFER_DEPTH = 256;
  localparam int EVENT_INDEX_W = $clog2(EVENT_BUFFER_DEPTH);
`ifdef KHB_PROOF_SIZE
  // four runs for each trigger of the shorter queue
  localparam int NUM_RUNS = 16;
`else
  localparam int NUM_RUNS = 128;
`endif
  localparam int RUN_INDEX_W = $clog2(NUM_RUNS);

  // crossing timing
  localparam int PHASES = 8;
  localparam int PHASE_W = $clog2(PHASES);
  localparam int SETTLE_PHASE = 5;
  localparam int CATCH_UP_PHASE = 2;
  localparam int CATCH_UP_DISTANCE = 2;
  localparam int LATENCY_MIN = 4;
  localparam int WINDOW_MAX = 4;
  localparam int WINDOW_W = $clog2(WINDOW_MAX);
  localparam int SLOT_DEADLINE = NUM_SLOTS - 4;

  // flow control
  localparam int COLUMN_CREDITS = 4;
  localparam int COLUMN_CREDIT_W = $clog2(COLUMN_CREDITS + 1);
  localparam int OUTPUT_CREDITS = 8;
  localparam int OUTPUT_CREDIT_W = $clog2(OUTPUT_CREDITS + 1);
  localparam int SERVICE_SHARE = 8;
  localparam int REPLY_DEPTH = 4;

  // admission accounting
  localparam int POOL = TOTAL_ENTRIES - NUM_COLUMNS * RESERVE;
  localparam int USAGE_W = $clog2(TOTAL_ENTRIES + 1);
  localparam int QUOTA_W = USAGE_W;
  localparam int QUOTA_RESET = TOTAL_ENTRIES;
  localparam int SLOT_COUNT_W = 6;
  localparam int SLOT_COUNT_CAP = (1 << SLOT_COUNT_W) - 1;
  localparam int LIST_COUNT_W = $clog2(NUM_COLUMNS * SLOT_COUNT_CAP + 1);
  localparam int THRESHOLD_W = 3;
  localparam int THRESHOLD_UNITY = 4;
  localparam int THRESHOLD_RESET = THRESHOLD_UNITY;
  localparam int RELEASE_GROUP = 4;
  localparam int RELEASE_GROUPS = NUM_COLUMNS / RELEASE_GROUP;
  localparam int RELEASE_GROUP_W = $clog2(RELEASE_GROUPS);

  // hit record
  localparam int REGION_W = 11;
  localparam int HIT_MAP_W = 4;
  localparam int TOT_W = 4;
  localparam int TOT_COUNT = 4;
  localparam int RECORD_W = REGION_W + HIT_MAP_W + TOT_COUNT * TOT_W + CROSSING_W;

  typedef struct packed {
    logic [REGION_W-1:0] region;
    logic [HIT_MAP_W-1:0] hit_map;
    logic [TOT_COUNT-1:0][TOT_W-1:0] tot;
    logic [CROSSING_W-1:0] stamp;
  } record_t;

  typedef struct packed {
    logic [COLUMN_W-1:0] column;
    record_t record;
  } column_record_t;

  // link word of a bank entry
  typedef struct packed {
    logic [ENTRY_W-1:0]  next;
    logic [COLUMN_W-1:0] column;
  } link_t;

  localparam int LINK_W = $bits(link_t);

  // crossing index slot
  typedef struct packed {
    logic [ENTRY_W-1:0] head;
    logic [ENTRY_W-1:0] tail;
    logic [LIST_COUNT_W-1:0] count;
  } list_t;

  localparam int LIST_W = $bits(list_t);

  typedef logic [NUM_COLUMNS-1:0][SLOT_COUNT_W-1:0] column_counts_t;

  typedef struct packed {
    list_t [NUM_BANKS-1:0] list;
    column_counts_t column_count;
    logic [NUM_COLUMNS-1:0] drop_mask;
  } slot_t;

  typedef struct packed {
    logic [NUM_BANKS-1:0] list;
    logic column_count;
    logic drop_mask;
  } slot_select_t;

  // secded check width of a systematic hsiao code
  function automatic int secded_check_width(input int data_width);
    int check;
    check = 2;
    while ((1 << (check - 1)) < data_width + check) begin
      check++;
    end
    return check;
  endfunction

  // output link words
  localparam int WORD_W = 64;
  localparam int WORD_TYPE_W = 2;

  typedef enum logic [WORD_TYPE_W-1:0] {
    WORD_RECORD  = 2'b00,
    WORD_HEADER  = 2'b01,
    WORD_SUMMARY = 2'b10,
    WORD_SERVICE = 2'b11
  } word_type_e;

  localparam int TAG_W = 8;
  localparam int EVENT_COUNT_W = $clog2(EVENT_BUFFER_DEPTH + 1);

  typedef struct packed {
    word_type_e word_type;
    logic [TAG_W-1:0] tag;
    logic [CROSSING_W-1:0] crossing;
    logic [WINDOW_W-1:0] window_less_one;
    logic [WORD_W-WORD_TYPE_W-TAG_W-CROSSING_W-WINDOW_W-1:0] reserved;
  } header_word_t;

  typedef struct packed {
    word_type_e word_type;
    logic [TAG_W-1:0] tag;
    logic uncorrectable;
    logic trigger_lost;
    logic crossing_lost;
    logic [WORD_W-WORD_TYPE_W-TAG_W-3-EVENT_COUNT_W-NUM_COLUMNS-1:0] reserved;
    logic [EVENT_COUNT_W-1:0] record_count;
    logic [NUM_COLUMNS-1:0] truncated;
  } summary_word_t;

  typedef struct packed {
    word_type_e word_type;
    logic uncorrectable;
    logic [COLUMN_W-1:0] column;
    logic [WORD_W-WORD_TYPE_W-1-COLUMN_W-RECORD_W-1:0] reserved;
    record_t record;
  } record_word_t;

  localparam int SERVICE_KIND_W = 2;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  typedef enum logic [SERVICE_KIND_W-1:0] {
    SERVICE_READBACK = 2'b01,
    SERVICE_REPORT   = 2'b10
  } service_kind_e;

  typedef struct packed {
    word_type_e word_type;
    service_kind_e kind;
    logic [APB_ADDR_W-1:0] address;
    logic [WORD_W-WORD_TYPE_W-SERVICE_KIND_W-APB_ADDR_W-APB_DATA_W-1:0] reserved;
    logic [APB_DATA_W-1:0] data;
  } service_word_t;

  // active configuration
  typedef struct packed {
    logic [CROSSING_W-1:0] latency;
    logic [WINDOW_W-1:0] window_less_one;
    logic [THRESHOLD_W-1:0] threshold;
    logic [NUM_COLUMNS-1:0][QUOTA_W-1:0] quota;
    logic [7:0] scrub_interval;
  } config_t;

  // upset sources, one corrected and one uncorrectable counter each
  typedef enum int {
    UPSET_DATA0 = 0,
    UPSET_DATA1 = 1,
    UPSET_DATA2 = 2,
    UPSET_DATA3 = 3,
    UPSET_LINK0 = 4,
    UPSET_LINK1 = 5,
    UPSET_LINK2 = 6,
    UPSET_LINK3 = 7,
    UPSET_INDEX = 8,
    UPSET_EVENT_BUFFER = 9,
    UPSET_TRIGGER_QUEUE = 10,
    UPSET_STATE = 11
  } upset_source_e;

  localparam int NUM_UPSET_SOURCES = 12;

  // words of UPSET_EVENT_BUFFER, UPSET_TRIGGER_QUEUE and UPSET_STATE that one cycle can find
  localparam int BUFFER_READS = 3;
  localparam int BUFFER_COUNT_W = $clog2(BUFFER_READS + 1);
  localparam int QUEUE_WORDS = 2 * TRIGGER_DEPTH;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_WORDS + 1);
  localparam int FREE_LIST_REGISTERS = 3;
  localparam int ADMISSION_REGISTERS = 2 * (NUM_COLUMNS + 1);
  localparam int STATE_REGISTERS = ADMISSION_REGISTERS + NUM_BANKS * FREE_LIST_REGISTERS;
  localparam int BANK_STATE_COUNT_W = $clog2(FREE_LIST_REGISTERS + 1);
  localparam int ADMISSION_STATE_COUNT_W = $clog2(ADMISSION_REGISTERS + 1);
  localparam int STATE_COUNT_W = $clog2(STATE_REGISTERS + 1);

  typedef struct packed {
    logic [NUM_COLUMNS-1:0] refused;
    logic [NUM_COLUMNS-1:0] late;
    logic [COLUMN_W:0] protocol_errors;
    logic trigger_accepted;
    logic trigger_lost;
    logic event_sent;
    logic run_cap_drop;
    logic crossing_lost;
    logic [1:0] credit_error;
    logic pointer_disagree;
    // one bit per source below UPSET_EVENT_BUFFER
    logic [UPSET_EVENT_BUFFER-1:0] corrected;
    logic [UPSET_EVENT_BUFFER-1:0] uncorrectable;
    // words found in the cycle
    logic [BUFFER_COUNT_W-1:0] buffer_corrected;
    logic [BUFFER_COUNT_W-1:0] buffer_uncorrectable;
    logic [QUEUE_COUNT_W-1:0] queue_corrected;
    logic queue_uncorrectable;
    logic [STATE_COUNT_W-1:0] state_corrected;
    logic [STATE_COUNT_W-1:0] state_uncorrectable;
  } counter_pulses_t;

  // crossing arithmetic on offsets from the expiry pointer
  function automatic logic [CROSSING_W-1:0] crossing_offset(input logic [CROSSING_W-1:0] crossing,
                                                            input logic [CROSSING_W-1:0] expiry);
    return crossing - expiry;
  endfunction

endpackage
