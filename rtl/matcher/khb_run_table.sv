module khb_run_table
  import khb_pkg::*;
#(
    localparam int RUN_POINTER_W = RUN_INDEX_W + 1,
    localparam int BUFFER_POINTER_W = EVENT_INDEX_W + 1,
    localparam int USE_W = 3,
    localparam int CAP_CODE_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [CROSSING_W-1:0] trigger_ptr,
    input logic [CROSSING_W-1:0] closed_limit,

    // run creation for one trigger
    input logic create_valid,
    input logic [CROSSING_W-1:0] create_crossing,
    input logic [WINDOW_W-1:0] create_window_less_one,
    output logic create_ready,
    output logic [RUN_INDEX_W-1:0] create_first_run,

    // crossings of triggers not yet created, their runs must stay
    input logic [1:0] hold_valid,
    input logic [1:0][CROSSING_W-1:0] hold_crossing,

    // crossing reader
    input logic [RUN_INDEX_W-1:0] fetch_index,
    output logic [CROSSING_W-1:0] fetch_crossing,
    output logic [CAP_CODE_W-1:0] fetch_cap_code,
    input logic [RUN_INDEX_W-1:0] stage_index,
    output logic [CROSSING_W-1:0] stage_crossing,
    output logic [CAP_CODE_W-1:0] stage_cap_code,
    input logic run_done,
    input logic [BUFFER_POINTER_W-1:0] run_start,
    input logic [BUFFER_POINTER_W-1:0] next_run_start,
    output logic [RUN_POINTER_W-1:0] copy_run,
    input logic [RUN_INDEX_W-1:0] gate_index,
    output logic [CROSSING_W-1:0] gate_crossing,
    output logic [BUFFER_POINTER_W-1:0] buffer_tail,

    // event builder
    input logic [RUN_INDEX_W-1:0] start_run,
    output logic [BUFFER_POINTER_W-1:0] start_value,
    input logic release_valid,
    input logic [RUN_INDEX_W-1:0] release_first_run,
    input logic [WINDOW_W:0] release_count,

    output logic [RUN_POINTER_W-1:0] run_head,
    output logic [RUN_POINTER_W-1:0] run_tail,
    output logic [NUM_RUNS-1:0][USE_W-1:0] run_use,
    output logic [NUM_RUNS-1:0] run_decrement,
    output logic [NUM_RUNS-1:0][CAP_CODE_W-1:0] run_cap_code
);

  localparam logic [CROSSING_W-1:0] STALE_MIN = CROSSING_W'(8);
  localparam logic [CROSSING_W-1:0] STALE_MAX = CROSSING_W'(NUM_SLOTS / 2);
  localparam int CAP_CODES = 6;
  localparam int RECENT_RUNS = WINDOW_MAX - 1;
  localparam int CAP_SUM_W = EVENT_COUNT_W + 2;

  logic [CROSSING_W-1:0] run_crossing[NUM_RUNS];
  logic [BUFFER_POINTER_W-1:0] run_start_table[NUM_RUNS];

  // newest covered crossing, always the crossing of the newest run
  logic [CROSSING_W-1:0] covered_end;
  logic covered_valid;

  // creation
  logic [WINDOW_W:0] create_window;
  logic [CROSSING_W-1:0] overlap_distance;
  logic overlap;
  logic [WINDOW_W:0] existing_count;
  logic [WINDOW_W:0] new_count;
  logic [RUN_POINTER_W-1:0] used_count;
  logic create_taken;
  logic [WINDOW_MAX-1:0][CROSSING_W-1:0] window_crossing;

  assign create_window = {1'b0, create_window_less_one} + 1'b1;
  assign overlap_distance = covered_end - create_crossing;
  assign overlap = covered_valid && overlap_distance < CROSSING_W'(WINDOW_MAX);

  always_comb begin
    existing_count   = '0;
    create_first_run = run_head[RUN_INDEX_W-1:0];
    if (overlap) begin
      create_first_run = run_head[RUN_INDEX_W-1:0] - 1'b1 - RUN_INDEX_W'(overlap_distance);
      if (overlap_distance[WINDOW_W:0] < create_window) begin
        existing_count = overlap_distance[WINDOW_W:0] + 1'b1;
      end else begin
        existing_count = create_window;
      end
    end
  end

  assign new_count = create_window - existing_count;
  assign used_count = run_head - run_tail;
  assign create_ready = {1'b0, used_count} + (RUN_POINTER_W + 1)'(new_count) <=
      (RUN_POINTER_W + 1)'(NUM_RUNS);
  assign create_taken = create_valid && create_ready;

  always_comb begin
    for (int offset = 0; offset < WINDOW_MAX; offset++) begin
      window_crossing[offset] = create_crossing + CROSSING_W'(offset);
    end
  end

  // A run cap is 256 >> code. New runs take the largest cap within 256 / W at which the whole
  // event still fits the event buffer, because a walk waits for space that only the oldest event
  // can free.
  logic [RECENT_RUNS-1:0][CAP_CODE_W-1:0] recent_cap_code;
  logic [RECENT_RUNS-1:0][CAP_CODE_W-1:0] recent_cap_next;
  logic [CAP_CODE_W-1:0] window_cap_code;
  logic [CAP_SUM_W-1:0] shared_cap_sum;
  logic [CAP_CODE_W-1:0] create_cap_code;

  always_comb begin
    case (create_window_less_one)
      2'd0: window_cap_code = CAP_CODE_W'(0);
      2'd1: window_cap_code = CAP_CODE_W'(1);
      default: window_cap_code = CAP_CODE_W'(2);
    endcase
  end

  // shared runs are the newest ones whenever a trigger creates any
  always_comb begin
    shared_cap_sum = '0;
    for (int run = 0; run < RECENT_RUNS; run++) begin
      if ((WINDOW_W + 1)'(run) < existing_count) begin
        shared_cap_sum += CAP_SUM_W'(EVENT_BUFFER_DEPTH) >> recent_cap_code[run];
      end
    end
  end

  always_comb begin
    create_cap_code = CAP_CODE_W'(CAP_CODES - 1);
    for (int code = CAP_CODES - 1; code >= 0; code--) begin
      if (CAP_CODE_W'(code) >= window_cap_code && shared_cap_sum +
          (CAP_SUM_W'(new_count) << (EVENT_INDEX_W - code)) <= CAP_SUM_W'(EVENT_BUFFER_DEPTH)) begin
        create_cap_code = CAP_CODE_W'(code);
      end
    end
  end

  // newest first
  always_comb begin
    for (int run = 0; run < RECENT_RUNS; run++) begin
      recent_cap_next[run] = create_cap_code;
      for (int older = 0; older < run; older++) begin
        if (new_count == (WINDOW_W + 1)'(run - older)) begin
          recent_cap_next[run] = recent_cap_code[older];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_cap_code <= '0;
    end else if (create_taken && new_count != '0) begin
      recent_cap_code <= recent_cap_next;
    end
  end

  // freeing the oldest run
  logic [RUN_INDEX_W-1:0] tail_index;
  logic [CROSSING_W-1:0] tail_crossing;
  logic [CROSSING_W-1:0] tail_age;
  logic tail_complete;
  logic tail_recent;
  logic tail_held;
  logic run_free;

  assign tail_index = run_tail[RUN_INDEX_W-1:0];
  assign tail_crossing = run_crossing[tail_index];
  assign tail_age = closed_limit - tail_crossing;
  assign tail_complete = run_tail != copy_run;
  assign tail_recent = RUN_POINTER_W'(run_head - run_tail) <= RUN_POINTER_W'(WINDOW_MAX);
  assign tail_held = tail_recent && ((hold_valid[0] && hold_crossing[0] == tail_crossing) ||
      (hold_valid[1] && hold_crossing[1] == tail_crossing));

  // A new trigger can share only the newest WINDOW_MAX runs, and only while the settled trigger
  // pointer has not passed their crossing. Any older complete run is free once it is unused,
  // because its age can have wrapped during a long hold.
  assign run_free = tail_complete && run_use[tail_index] == '0 && !tail_held &&
      (!tail_recent || tail_age != '0);

  // per-run state
  always_ff @(posedge clk) begin
    for (int index = 0; index < NUM_RUNS; index++) begin
      logic [RUN_INDEX_W-1:0] offset;
      offset = RUN_INDEX_W'(index) - create_first_run;
      if (create_taken && offset >= RUN_INDEX_W'(existing_count) &&
          offset < RUN_INDEX_W'(create_window)) begin
        run_crossing[index] <= window_crossing[offset[WINDOW_W-1:0]];
        run_cap_code[index] <= create_cap_code;
      end
    end
  end

  always_comb begin
    for (int index = 0; index < NUM_RUNS; index++) begin
      logic [RUN_INDEX_W-1:0] offset;
      offset = RUN_INDEX_W'(index) - release_first_run;
      run_decrement[index] = release_valid && offset < RUN_INDEX_W'(release_count);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_use <= '0;
    end else begin
      for (int index = 0; index < NUM_RUNS; index++) begin
        logic [RUN_INDEX_W-1:0] offset;
        logic increment;
        logic allocate;
        offset = RUN_INDEX_W'(index) - create_first_run;
        increment = create_taken && offset < RUN_INDEX_W'(existing_count);
        allocate = create_taken && offset >= RUN_INDEX_W'(existing_count) &&
            offset < RUN_INDEX_W'(create_window);
        if (allocate) begin
          run_use[index] <= USE_W'(1);
        end else if (increment && !run_decrement[index]) begin
          run_use[index] <= run_use[index] + 1'b1;
        end else if (!increment && run_decrement[index] && run_use[index] != '0) begin
          run_use[index] <= run_use[index] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (run_done) begin
      run_start_table[copy_run[RUN_INDEX_W-1:0]] <= run_start;
    end
  end

  // pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_head <= '0;
      run_tail <= '0;
      copy_run <= '0;
      covered_end <= '0;
      covered_valid <= 1'b0;
    end else begin
      if (create_taken) begin
        run_head <= run_head + RUN_POINTER_W'(new_count);
      end
      if (run_free) begin
        run_tail <= run_tail + 1'b1;
      end
      if (run_done) begin
        copy_run <= copy_run + 1'b1;
      end
      if (create_taken && new_count != '0) begin
        covered_end   <= window_crossing[create_window_less_one];
        covered_valid <= 1'b1;
      end else if (trigger_ptr - covered_end >= STALE_MIN &&
                   trigger_ptr - covered_end < STALE_MAX) begin
        // stale long before a wrap could alias it with a new trigger crossing
        covered_valid <= 1'b0;
      end
    end
  end

  // lookups
  assign fetch_crossing = run_crossing[fetch_index];
  assign fetch_cap_code = run_cap_code[fetch_index];
  assign stage_crossing = run_crossing[stage_index];
  assign stage_cap_code = run_cap_code[stage_index];
  assign gate_crossing = run_crossing[gate_index];
  assign start_value = run_start_table[start_run];

  // The tail is registered, so the reader sees the space one cycle late, never too early.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_tail <= '0;
    end else if (tail_complete) begin
      buffer_tail <= run_start_table[tail_index];
    end else begin
      buffer_tail <= next_run_start;
    end
  end

endmodule
