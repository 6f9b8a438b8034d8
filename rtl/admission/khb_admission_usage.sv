module khb_admission_usage
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic increment,
    input logic [NUM_COLUMNS-1:0] increment_hit,
    input logic release_valid,
    input logic [RELEASE_GROUP_W-1:0] release_group,
    input logic [RELEASE_GROUP-1:0][SLOT_COUNT_W-1:0] release_amount,
    input logic reload_valid,
    input logic [COLUMN_W-1:0] reload_column,
    input logic [USAGE_W-1:0] reload_value,
    output logic [NUM_COLUMNS-1:0][USAGE_W-1:0] usage,
    output logic [USAGE_W-1:0] shared,
    output logic shared_trusted,
    output logic untrusted_ahead,
    output logic [ADMISSION_STATE_COUNT_W-1:0] corrected,
    output logic [ADMISSION_STATE_COUNT_W-1:0] uncorrectable
);

  localparam int DROP_SUM_W = SLOT_COUNT_W + $clog2(RELEASE_GROUP);
  localparam int NUM_COUNTERS = NUM_COLUMNS + 1;
  localparam int NUM_WORDS = 2 * NUM_COUNTERS;

  function automatic logic [USAGE_W-1:0] above_reserve(input logic [USAGE_W-1:0] value);
    return (value > USAGE_W'(RESERVE)) ? value - USAGE_W'(RESERVE) : '0;
  endfunction

  // per-column release amounts
  logic [NUM_COLUMNS-1:0][SLOT_COUNT_W-1:0] amount;

  always_comb begin
    for (int group = 0; group < RELEASE_GROUPS; group++) begin
      for (int member = 0; member < RELEASE_GROUP; member++) begin
        amount[group*RELEASE_GROUP+member] =
            (release_valid && release_group == RELEASE_GROUP_W'(group)) ?
            release_amount[member] : '0;
      end
    end
  end

  // audit reload, one cycle late
  logic [NUM_COLUMNS-1:0] admitted_last;
  logic [USAGE_W-1:0] reload_start;
  logic [USAGE_W-1:0] reload_released;
  logic [USAGE_W-1:0] reload_advanced;
  logic reload_due;
  logic [COLUMN_W-1:0] reload_due_column;
  logic [USAGE_W-1:0] reload_due_value;

  // The audit value lacks the admission decided in the previous cycle, which it sees only
  // from the write stage, so that admission is added back here.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admitted_last <= '0;
    end else begin
      admitted_last <= increment ? increment_hit : '0;
    end
  end

  // The reload is registered to keep the audit bus off the shared-count path. The value
  // carries the return and the admission of the cycle between, as the counter would.
  assign reload_start = admitted_last[reload_column] ? reload_value + 1'b1 : reload_value;
  assign reload_released = (reload_start > USAGE_W'(amount[reload_column])) ?
      reload_start - USAGE_W'(amount[reload_column]) : '0;
  assign reload_advanced = (increment && increment_hit[reload_column]) ?
      reload_released + 1'b1 : reload_released;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reload_due <= 1'b0;
    end else begin
      reload_due <= reload_valid;
    end
  end

  always_ff @(posedge clk) begin
    reload_due_column <= reload_column;
    reload_due_value  <= reload_advanced;
  end

  // reloaded column
  logic [NUM_COLUMNS-1:0] reload_hit;
  logic [USAGE_W-1:0] reload_base;
  logic [USAGE_W-1:0] reload_old;
  logic [USAGE_W-1:0] shared_base;
  logic [NUM_COLUMNS-1:0][USAGE_W-1:0] base;

  assign reload_hit = reload_due ? NUM_COLUMNS'(1) << reload_due_column : '0;
  assign reload_base = reload_due_value;
  assign reload_old = usage[reload_due_column];
  assign shared_base = reload_due ? shared + above_reserve(
      reload_base
  ) - above_reserve(
      reload_old
  ) : shared;

  always_comb begin
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      base[column] = reload_hit[column] ? reload_base : usage[column];
    end
  end

  logic [NUM_COLUMNS-1:0][USAGE_W-1:0] released;
  logic [NUM_COLUMNS-1:0][USAGE_W-1:0] released_plus;
  logic [NUM_COLUMNS-1:0] released_above;
  logic [NUM_COLUMNS-1:0][USAGE_W-1:0] usage_next;
  logic [NUM_COLUMNS-1:0] usage_load;

  // release and admission of one column merge in the same cycle
  always_comb begin
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      released[column] = (base[column] > USAGE_W'(amount[column])) ?
          base[column] - USAGE_W'(amount[column]) : '0;
      released_plus[column] = released[column] + 1'b1;
      released_above[column] = released[column] >= USAGE_W'(RESERVE);
      usage_next[column] = (increment && increment_hit[column]) ?
          released_plus[column] : released[column];
      usage_load[column] = amount[column] != '0 || (increment && increment_hit[column]) ||
          reload_hit[column];
    end
  end

  // shared count update, from the four released columns and one admission
  logic [RELEASE_GROUP-1:0][USAGE_W-1:0] group_usage;
  logic [RELEASE_GROUP-1:0][SLOT_COUNT_W-1:0] group_drop;
  logic [DROP_SUM_W-1:0] shared_drop;
  logic shared_bump;
  logic [USAGE_W-1:0] shared_less;
  logic [USAGE_W-1:0] shared_less_plus;
  logic [USAGE_W-1:0] shared_next;

  always_comb begin
    shared_drop = '0;
    for (int member = 0; member < RELEASE_GROUP; member++) begin
      group_usage[member] = base[{release_group, RELEASE_GROUP_W'(member)}];
      if (!release_valid) begin
        group_drop[member] = '0;
      end else if (above_reserve(group_usage[member]) < USAGE_W'(release_amount[member])) begin
        group_drop[member] = SLOT_COUNT_W'(above_reserve(group_usage[member]));
      end else begin
        group_drop[member] = release_amount[member];
      end
      shared_drop = shared_drop + DROP_SUM_W'(group_drop[member]);
    end
  end

  // the late admission only picks between two sums formed ahead of it
  assign shared_bump = increment && (increment_hit & released_above) != '0;
  assign shared_less = shared_base - USAGE_W'(shared_drop);
  assign shared_less_plus = shared_less + 1'b1;
  assign shared_next = shared_bump ? shared_less_plus : shared_less;

  // coded counters, two words each
  logic [NUM_WORDS-1:0] counter_corrected;
  logic [NUM_WORDS-1:0] counter_uncorrectable;
  logic [NUM_WORDS-1:0] counter_uncorrectable_seen;
  logic [NUM_WORDS-1:0] counter_uncorrectable_first;
  logic [NUM_COUNTERS-1:0] first_bad;
  logic [NUM_COUNTERS-1:0] twin_bad;
  logic [NUM_COUNTERS-1:0] twin_used;
  logic [NUM_COUNTERS-1:0] counter_load;
  logic [NUM_COUNTERS-1:0][USAGE_W-1:0] counter_next;
  logic [NUM_COUNTERS-1:0][USAGE_W-1:0] first_value;
  logic [NUM_COUNTERS-1:0][USAGE_W-1:0] twin_value;
  logic [NUM_COUNTERS-1:0][USAGE_W-1:0] counter_value;
  logic [NUM_COLUMNS-1:0] usage_lost;

  assign first_bad = counter_uncorrectable[NUM_COUNTERS-1:0];
  assign twin_bad  = counter_uncorrectable[NUM_WORDS-1:NUM_COUNTERS];
  assign twin_used = first_bad & ~twin_bad;

  // shared count recount, one column per cycle
  logic recount_start;
  logic recount_active;
  logic recount_last;
  logic [COLUMN_W-1:0] recount_column;
  logic [USAGE_W-1:0] recount_sum;
  logic [USAGE_W-1:0] recount_next;
  logic [NUM_COLUMNS-1:0] recounted;
  logic [USAGE_W-1:0] recounted_change;

  assign recount_start = |counter_uncorrectable_first;
  assign recount_last = recount_active && recount_column == COLUMN_W'(NUM_COLUMNS - 1) &&
      !recount_start;

  always_comb begin
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      recounted[column] = column <= int'(recount_column);
    end
  end

  // Updates of columns already in the sum are added as they happen, the same terms that move
  // the shared count, so the sum is exact in the cycle it is written.
  always_comb begin
    recounted_change = '0;
    if (reload_due && recounted[reload_due_column]) begin
      recounted_change = above_reserve(reload_base) - above_reserve(reload_old);
    end
    for (int member = 0; member < RELEASE_GROUP; member++) begin
      if (recounted[{release_group, RELEASE_GROUP_W'(member)}]) begin
        recounted_change = recounted_change - USAGE_W'(group_drop[member]);
      end
    end
    if (increment && (increment_hit & released_above & recounted) != '0) begin
      recounted_change = recounted_change + 1'b1;
    end
  end

  assign recount_next = recount_sum + above_reserve(usage[recount_column]) + recounted_change;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recount_active <= 1'b0;
      recount_column <= '0;
      recount_sum <= '0;
    end else if (recount_start) begin
      recount_active <= 1'b1;
      recount_column <= '0;
      recount_sum <= '0;
    end else if (recount_active) begin
      recount_active <= !recount_last;
      recount_column <= recount_column + 1'b1;
      recount_sum <= recount_next;
    end
  end

  // no pool decisions from the shared count between an upset and the end of its recount
  assign shared_trusted = !recount_active && !recount_start;

  // still untrusted three cycles on, at the decision of a take in the next cycle
  assign untrusted_ahead = recount_start ||
      (recount_active && recount_column <= COLUMN_W'(NUM_COLUMNS - 4));

  assign counter_load = {increment || release_valid || reload_due || recount_last, usage_load};
  assign counter_next = {recount_last ? recount_next : shared_next, usage_next};

  // A word that reads uncorrectable is replaced by its twin and rewritten from it, so a double
  // error in one word never reaches a decision or the recount.
  logic [NUM_COUNTERS-1:0] first_load;
  logic [NUM_COUNTERS-1:0] twin_load;
  logic [NUM_COUNTERS-1:0][USAGE_W-1:0] first_next;
  logic [NUM_COUNTERS-1:0][USAGE_W-1:0] twin_next;

  always_comb begin
    for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
      first_load[counter] = counter_load[counter] || twin_used[counter];
      twin_load[counter] = counter_load[counter] || (twin_bad[counter] && !first_bad[counter]);
      first_next[counter] = counter_load[counter] ? counter_next[counter] : twin_value[counter];
      twin_next[counter] = counter_load[counter] ? counter_next[counter] : first_value[counter];
      counter_value[counter] = twin_used[counter] ? twin_value[counter] : first_value[counter];
    end
  end

  for (genvar column = 0; column < NUM_COLUMNS; column++) begin : g_usage
    khb_coded_reg #(
        .WIDTH(USAGE_W),
        .RESET_VALUE('0)
    ) u_usage (
        .clk(clk),
        .rst_n(rst_n),
        .load(first_load[column]),
        .next(first_next[column]),
        .value(first_value[column]),
        .corrected(counter_corrected[column]),
        .uncorrectable(counter_uncorrectable[column])
    );

    khb_coded_reg #(
        .WIDTH(USAGE_W),
        .RESET_VALUE('0)
    ) u_twin (
        .clk(clk),
        .rst_n(rst_n),
        .load(twin_load[column]),
        .next(twin_next[column]),
        .value(twin_value[column]),
        .corrected(counter_corrected[NUM_COUNTERS+column]),
        .uncorrectable(counter_uncorrectable[NUM_COUNTERS+column])
    );
  end

  khb_coded_reg #(
      .WIDTH(USAGE_W),
      .RESET_VALUE('0)
  ) u_shared (
      .clk(clk),
      .rst_n(rst_n),
      .load(first_load[NUM_COLUMNS]),
      .next(first_next[NUM_COLUMNS]),
      .value(first_value[NUM_COLUMNS]),
      .corrected(counter_corrected[NUM_COLUMNS]),
      .uncorrectable(counter_uncorrectable[NUM_COLUMNS])
  );

  khb_coded_reg #(
      .WIDTH(USAGE_W),
      .RESET_VALUE('0)
  ) u_shared_twin (
      .clk(clk),
      .rst_n(rst_n),
      .load(twin_load[NUM_COLUMNS]),
      .next(twin_next[NUM_COLUMNS]),
      .value(twin_value[NUM_COLUMNS]),
      .corrected(counter_corrected[NUM_WORDS-1]),
      .uncorrectable(counter_uncorrectable[NUM_WORDS-1])
  );

  assign usage = counter_value[NUM_COLUMNS-1:0];
  assign shared = counter_value[NUM_COLUMNS];
  assign usage_lost = first_bad[NUM_COLUMNS-1:0] & twin_bad[NUM_COLUMNS-1:0];

  // pulse once per uncorrectable word because its bits stay until the next load
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counter_uncorrectable_seen <= '0;
    end else begin
      counter_uncorrectable_seen <= counter_uncorrectable;
    end
  end

  assign counter_uncorrectable_first = counter_uncorrectable & ~counter_uncorrectable_seen;

  // Words found in a cycle are counted each on its own. The counts are registered to keep the
  // popcount behind the decoders off the counter add, so they reach the counter a cycle later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corrected <= '0;
      uncorrectable <= '0;
    end else begin
      corrected <= ADMISSION_STATE_COUNT_W'($countones(counter_corrected));
      uncorrectable <= ADMISSION_STATE_COUNT_W'($countones(counter_uncorrectable_first));
    end
  end

endmodule
