module khb_admission_checker
  import khb_pkg::*;
#(
    localparam int PREFETCH_W = 2,
    localparam int WAIT_LIMIT = 16,
    localparam int WAIT_W = $clog2(WAIT_LIMIT + 2)
) (
    input logic clk,
    input logic rst_n,
    input logic [PHASE_W-1:0] phase,
    input logic [CROSSING_W-1:0] write_pointer,
    input logic [CROSSING_W-1:0] trigger_pointer,
    input logic [CROSSING_W-1:0] expiry_pointer,
    input config_t active_config,
    input logic take,
    input logic record_valid,
    input logic record_ready,
    input logic frame_cycle,
    input logic offered_open,
    input logic placeable,
    input logic any_free,
    input column_record_t offered,
    input logic reservation_valid,
    input logic [BANK_W-1:0] reservation_bank,
    input logic [NUM_BANKS-1:0] bank_in_service,
    input logic [NUM_BANKS-1:0][PREFETCH_W-1:0] bank_prefetch_count,
    input logic [NUM_BANKS-1:0][PREFETCH_W-1:0] reserved,
    input logic index_read_request,
    input logic index_read_grant,
    input logic index_read_valid,
    input logic index_write_request,
    input logic [NUM_BANKS-1:0] append_valid,
    input logic [NUM_COLUMNS-1:0][USAGE_W-1:0] usage,
    input logic state_uncorrectable,
    input logic [NUM_COLUMNS-1:0] usage_lost,
    input logic shared_trusted,
    input logic recount_active,
    input logic recount_last,
    input logic decide_open,
    input logic [COLUMN_W-1:0] decide_column,
    input logic admit,
    input logic bank_ok,
    input logic slot_bad,
    input logic count_ok,
    input logic quota_ok,
    input logic reserve_ok,
    input logic pool_ok,
    input logic threshold_ok,
    input logic [NUM_COLUMNS-1:0] refused,
    input logic [NUM_COLUMNS-1:0] late,
    input logic release_valid,
    input logic [RELEASE_GROUP_W-1:0] release_group,
    input logic [RELEASE_GROUP-1:0][SLOT_COUNT_W-1:0] release_amount,
    input logic [BANK_W-1:0] decide_bank,
    input logic [CROSSING_W-1:0] decide_slot,
    input logic audit_take,
    input logic [COLUMN_W-1:0] audit_take_column,
    input logic [BANK_W-1:0] audit_take_bank,
    input logic [CROSSING_W-1:0] audit_take_slot,
    input logic [NUM_BANKS-1:0][PREFETCH_W-1:0] audit_prefetch_count,
    input logic [NUM_COLUMNS-1:0][USAGE_W-1:0] audit_usage,
    input logic [USAGE_W-1:0] audit_shared,
    input logic reload_valid,
    input logic [COLUMN_W-1:0] reload_column,
    input logic [USAGE_W-1:0] reload_value
);

  localparam logic [PHASE_W-1:0] RELEASE_PHASE = PHASE_W'(SETTLE_PHASE);
  localparam logic [PHASE_W-1:0] READER_PHASE = PHASE_W'(SETTLE_PHASE + 1);

  // A check that looks back n cycles waits until rst_n has been high for n cycles, because the
  // stages still show the state from before the reset during a reset cycle.
  logic [2:0] running;

  always_ff @(posedge clk) begin
    running <= {running[1:0], rst_n};
  end

  // Usage cannot be checked once both words of a usage counter were lost. An upset of one word
  // is covered by its twin, and the shared count is recounted, so every check stays in force.
  logic state_lost;
  logic state_lost_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_lost_before <= 1'b0;
    end else if (state_lost) begin
      state_lost_before <= 1'b1;
    end
  end

  assign state_lost = state_lost_before || usage_lost != '0;

  // A reload value stands for the column before the admission decided in the previous cycle,
  // so the model adds that admission back.
  logic admitted_before;
  logic [COLUMN_W-1:0] admitted_column;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admitted_before <= 1'b0;
    end else begin
      admitted_before <= admit;
    end
    admitted_column <= decide_column;
  end

  // usage from admissions, releases and reloads alone
  logic [NUM_COLUMNS-1:0][USAGE_W-1:0] usage_model;
  logic [NUM_COLUMNS-1:0][USAGE_W-1:0] usage_model_next;

  function automatic logic [USAGE_W-1:0] advance(input logic [USAGE_W-1:0] start, input int column);
    logic [SLOT_COUNT_W-1:0] amount;
    logic [USAGE_W-1:0] value;
    amount = '0;
    if (release_valid && int'(release_group) == column / RELEASE_GROUP) begin
      amount = release_amount[column%RELEASE_GROUP];
    end
    value = (start > USAGE_W'(amount)) ? start - USAGE_W'(amount) : '0;
    if (admit && int'(decide_column) == column) begin
      value = value + 1'b1;
    end
    return value;
  endfunction

  // A reload lands one cycle after the audit sends it, with the updates of that cycle.
  logic reload_landing;
  logic [COLUMN_W-1:0] reload_landing_column;
  logic [USAGE_W-1:0] reload_landing_value;

  always_comb begin
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      if (reload_landing && int'(reload_landing_column) == column) begin
        usage_model_next[column] = advance(reload_landing_value, column);
      end else begin
        usage_model_next[column] = advance(usage_model[column], column);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      usage_model <= '0;
      reload_landing <= 1'b0;
    end else begin
      usage_model <= usage_model_next;
      reload_landing <= reload_valid;
    end
    reload_landing_column <= reload_column;
    reload_landing_value <= advance(
        reload_value + USAGE_W'(admitted_before && admitted_column == reload_column),
        int'(reload_column)
    );
  end

  int shared_sum;

  always_comb begin
    shared_sum = 0;
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      if (int'(usage[column]) > RESERVE) begin
        shared_sum += int'(usage[column]) - RESERVE;
      end
    end
  end

  usage_follows_updates :
  assert property (@(posedge clk) disable iff (!rst_n || state_lost) audit_usage == usage_model);

  // the recount that follows a counter upset brings the sum back
  shared_is_sum_above_reserve :
  assert property (@(posedge clk) disable iff (!rst_n || state_uncorrectable || recount_active)
      int'(audit_shared) == shared_sum);

  shared_exact_after_recount :
  assert property (@(posedge clk) disable iff (!rst_n || !running[0] || state_uncorrectable) $past(
      recount_last
  ) |-> int'(audit_shared) == shared_sum);

  shared_untrusted_only_in_recount :
  assert property (@(posedge clk) disable iff (!rst_n)
      !shared_trusted |-> recount_active || state_uncorrectable);

  no_pool_from_untrusted_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit && !shared_trusted |-> int'(usage[decide_column]) < RESERVE);

  // decision
  usage_below_quota_at_admission :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit |-> usage[decide_column] < active_config.quota[decide_column]);

  reserve_never_denied :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_open && bank_ok && !slot_bad && count_ok &&
      usage[decide_column] < active_config.quota[decide_column] &&
      int'(usage[decide_column]) < RESERVE |-> admit);

  // With every bank in service from the take on and the counters intact, a record below its
  // reserve always finds an entry, because the reserves and the pool add up to the banks.
  logic [NUM_BANKS-1:0] in_service_before;
  logic [NUM_BANKS-1:0] in_service_take;

  always_ff @(posedge clk) begin
    in_service_before <= bank_in_service;
    in_service_take   <= in_service_before;
  end

  // records let through without a reservation are refused by the counts of the cycle before
  logic placeable_read;
  logic placeable_decide;

  always_ff @(posedge clk) begin
    placeable_read   <= placeable;
    placeable_decide <= placeable_read;
  end

  reserve_finds_an_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !(&running[1:0]) || state_lost)
      decide_open && placeable_decide && &bank_in_service && &in_service_before &&
      &in_service_take && !slot_bad &&
      count_ok && usage[decide_column] < active_config.quota[decide_column] &&
      int'(usage[decide_column]) < RESERVE |-> admit);

  // A record let through as refused must be refused by more than its missing entry. Only a
  // QUOTA or THRESHOLD change or a bank back in service between its counts and its decision
  // may admit it.
  refusal_prediction_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !(&running) || state_lost)
      decide_open && !placeable_decide && active_config.quota == $past(
      active_config.quota, 3
  ) && active_config.threshold == $past(
      active_config.threshold, 3
  ) && ($past(
      bank_in_service
  ) & ~$past(
      bank_in_service, 3
  )) == '0 |-> slot_bad || !count_ok || !quota_ok ||
      !(reserve_ok || (shared_trusted && pool_ok && threshold_ok)));

  admitted_into_prefetched_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit |-> bank_in_service[decide_bank] && bank_prefetch_count[decide_bank] != '0);

  slot_read_before_decision :
  assert property (@(posedge clk) disable iff (!rst_n) decide_open |-> index_read_valid);

  one_outcome_per_record :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(refused | late));

  logic unused_inputs;

  assign unused_inputs = ^{
      offered.column,
      active_config.latency,
      active_config.window_less_one,
      active_config.threshold,
      active_config.scrub_interval
  };

  // take
  logic [CROSSING_W-1:0] stamp;
  logic open_now;

  assign stamp = offered.record.stamp;
  assign open_now = CROSSING_W'(trigger_pointer - expiry_pointer) <
      CROSSING_W'(stamp - expiry_pointer) &&
      CROSSING_W'(stamp - expiry_pointer) <= CROSSING_W'(write_pointer - expiry_pointer);

  take_in_own_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> phase != RELEASE_PHASE && phase != READER_PHASE);

  // waits for a prefetched entry
  logic [WAIT_W-1:0] waited;

  always_ff @(posedge clk) begin
    if (!rst_n || take || !record_valid) begin
      waited <= '0;
    end else if (frame_cycle && waited <= WAIT_W'(WAIT_LIMIT)) begin
      waited <= waited + 1'b1;
    end
  end

  wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) waited <= WAIT_W'(WAIT_LIMIT));

  late_record_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && frame_cycle && !offered_open |-> record_ready);

  refused_column_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && frame_cycle && !placeable |-> record_ready);

  no_wait_without_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_valid && frame_cycle && !any_free |-> record_ready);

  admission_read_granted :
  assert property (@(posedge clk) disable iff (!rst_n) index_read_request |-> index_read_grant);

  index_write_three_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || !(&running)) index_write_request |-> $past(
      index_read_grant, 3
  ));

  appended_only_when_open :
  assert property (@(posedge clk) disable iff (!rst_n || !(&running)) append_valid != '0 |-> $past(
      take && open_now, 3
  ));

  one_append :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(append_valid));

  // audit take in the cycle of the index write and the append
  take_published_at_write :
  assert property (@(posedge clk) disable iff (!rst_n || !running[0]) audit_take == $past(admit));

  take_names_its_record :
  assert property (@(posedge clk) disable iff (!rst_n || !running[0])
      audit_take |-> audit_take_column == $past(
      decide_column
  ) && audit_take_bank == $past(
      decide_bank
  ) && audit_take_slot == $past(
      decide_slot
  ) && index_write_request && append_valid[audit_take_bank]);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    prefetch_covers_reservations :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_in_service[bank] |-> audit_prefetch_count[bank] >= reserved[bank]);

    append_holds_reservation :
    assert property (@(posedge clk) disable iff (!rst_n || !(&running))
        append_valid[bank] |-> $past(
        take && reservation_valid && reservation_bank == BANK_W'(bank), 3
    ));

    reservation_on_prefetch :
    assert property (@(posedge clk) disable iff (!rst_n)
        take && reservation_valid && reservation_bank == BANK_W'(bank) |->
        bank_in_service[bank] && bank_prefetch_count[bank] > reserved[bank]);
  end

endmodule

bind khb_admission khb_admission_checker u_checker (
    .*,
    .record_valid(record_bus.valid),
    .record_ready(record_bus.ready),
    .state_uncorrectable(u_usage.recount_start),
    .usage_lost(u_usage.usage_lost),
    .recount_active(u_usage.recount_active),
    .recount_last(u_usage.recount_last),
    .decide_slot(stage2.entry.record.stamp),
    .audit_take(audit_bus.take),
    .audit_take_column(audit_bus.take_column),
    .audit_take_bank(audit_bus.take_bank),
    .audit_take_slot(audit_bus.take_slot),
    .audit_prefetch_count(audit_bus.prefetch_count),
    .audit_usage(audit_bus.usage),
    .audit_shared(audit_bus.shared),
    .reload_valid(audit_bus.reload_valid),
    .reload_column(audit_bus.reload_column),
    .reload_value(audit_bus.reload_value)
);
