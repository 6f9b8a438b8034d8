module khb_admission
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    khb_timebase_if.client time_bus,
    input config_t active_config,
    khb_stream_if.sink record_bus,
    khb_index_if.client index_bus,
    khb_bank_if.admission bank_bus[NUM_BANKS],
    khb_usage_if.admission usage_bus,
    khb_audit_if.admission audit_bus,
    output logic [NUM_COLUMNS-1:0] refused,
    output logic [NUM_COLUMNS-1:0] late,
    output logic [ADMISSION_STATE_COUNT_W-1:0] state_corrected,
    output logic [ADMISSION_STATE_COUNT_W-1:0] state_uncorrectable
);

  localparam logic [PHASE_W-1:0] RELEASE_PHASE = PHASE_W'(SETTLE_PHASE);
  localparam logic [PHASE_W-1:0] READER_PHASE = PHASE_W'(SETTLE_PHASE + 1);
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(PHASES - 1);
  localparam int PREFETCH_W = 2;
  localparam int SCALED_W = USAGE_W + THRESHOLD_UNITY;

  typedef struct packed {
    logic open;
    logic reserved;
    logic [BANK_W-1:0] bank;
    column_record_t entry;
  } take_t;

  // bank ports as arrays
  logic [NUM_BANKS-1:0] bank_in_service;
  logic [NUM_BANKS-1:0] bank_has_free;
  logic [NUM_BANKS-1:0][PREFETCH_W-1:0] bank_prefetch_count;
  logic [NUM_BANKS-1:0][ENTRY_W-1:0] bank_prefetch_entry;
  logic [NUM_BANKS-1:0] append_valid;
  logic [NUM_BANKS-1:0] quarantine_request;
  record_t append_record;
  link_t append_link;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign bank_in_service[bank] = bank_bus[bank].in_service;
    assign bank_has_free[bank] = bank_bus[bank].has_free;
    assign bank_prefetch_count[bank] = bank_bus[bank].prefetch_count;
    assign bank_prefetch_entry[bank] = bank_bus[bank].prefetch_entry;
    assign bank_bus[bank].append_valid = append_valid[bank];
    assign bank_bus[bank].append_record = append_record;
    assign bank_bus[bank].append_link = append_link;
    assign bank_bus[bank].admission_quarantine = quarantine_request[bank];
  end

  logic [PHASE_W-1:0] phase;
  logic [CROSSING_W-1:0] write_pointer;
  logic [CROSSING_W-1:0] trigger_pointer;
  logic [CROSSING_W-1:0] expiry_pointer;

  assign phase = time_bus.phase;
  assign write_pointer = time_bus.write_ptr;
  assign trigger_pointer = time_bus.trigger_ptr;
  assign expiry_pointer = time_bus.expiry_ptr;

  // bank reservation
  logic [NUM_BANKS-1:0][PREFETCH_W-1:0] reserved;
  logic [NUM_BANKS-1:0] unreserved;
  logic [NUM_BANKS-1:0] bank_choice;
  logic [NUM_BANKS-1:0] bank_grant;
  logic [BANK_W-1:0] reservation_bank;
  logic reservation_valid;
  logic any_free;
  logic frame_cycle;
  logic take;
  logic reserve;
  logic placeable;
  logic [NUM_COLUMNS-1:0] entry_needless;
  column_record_t offered;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      unreserved[bank] = bank_in_service[bank] && bank_prefetch_count[bank] > reserved[bank];
    end
  end

  khb_rr_arbiter #(
      .N(NUM_BANKS)
  ) u_bank_choice (
      .clk(clk),
      .rst_n(rst_n),
      .request(unreserved),
      .advance(reserve),
      .grant(bank_choice),
      .grant_index(reservation_bank),
      .any(reservation_valid)
  );

  // open check with the pointers of this cycle
  logic [CROSSING_W-1:0] trigger_offset;
  logic [CROSSING_W-1:0] stamp_offset;
  logic [CROSSING_W-1:0] write_offset;
  logic offered_open;

  assign offered = column_record_t'(record_bus.data);
  assign trigger_offset = crossing_offset(trigger_pointer, expiry_pointer);
  assign stamp_offset = crossing_offset(offered.record.stamp, expiry_pointer);
  assign write_offset = crossing_offset(write_pointer, expiry_pointer);
  assign offered_open = trigger_offset < stamp_offset && stamp_offset <= write_offset;

  // A record waits for a prefetched entry only while some bank in service has a free one or
  // a list on its way from a started release. Counting those lists keeps a record whose usage
  // return is already visible to its decision from being taken before the splice and refused.
  // Late records, records that no bank can place and records that their decision refuses
  // whatever the entry go through to be counted. The last still reserve an entry when one is
  // there.
  assign any_free = |(bank_in_service & (bank_has_free | usage_bus.splice_coming));
  assign frame_cycle = phase != RELEASE_PHASE && phase != READER_PHASE && !index_bus.read_yield;
  assign placeable = offered_open && !entry_needless[offered.column];
  assign record_bus.ready = frame_cycle && (reservation_valid || !any_free || !placeable);
  assign take = record_bus.valid && record_bus.ready;
  assign reserve = take && offered_open && reservation_valid;
  assign bank_grant = offered_open ? bank_choice : '0;

  // late records need no slot
  logic index_read_request;
  logic index_read_grant;
  logic index_read_valid;
  logic index_write_request;

  assign index_read_request = take && offered_open;
  assign index_bus.read_request = index_read_request;
  assign index_bus.read_slot = offered.record.stamp;
  assign index_read_grant = index_bus.read_grant;
  assign index_read_valid = index_bus.read_valid;

  // take and read stages
  logic  stage1_valid;
  logic  stage2_valid;
  take_t stage1;
  take_t stage2;
  take_t taken;

  assign taken = '{
          open: offered_open,
          reserved: offered_open && reservation_valid,
          bank: reservation_bank,
          entry: offered
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
    end else begin
      stage1_valid <= take;
      stage2_valid <= stage1_valid;
    end
  end

  // column decoded a stage early to keep the select fanout off the decision path
  logic [NUM_COLUMNS-1:0] column_hit;

  always_ff @(posedge clk) begin
    stage1 <= taken;
    stage2 <= stage1;
    column_hit <= NUM_COLUMNS'(1) << stage1.entry.column;
  end

  // decide
  logic [NUM_COLUMNS-1:0][USAGE_W-1:0] usage;
  logic [USAGE_W-1:0] shared;
  logic shared_trusted;
  logic untrusted_ahead;
  logic [USAGE_W-1:0] pool_capacity;
  slot_t slot_view;
  slot_select_t slot_error;
  logic [COLUMN_W-1:0] decide_column;
  logic [BANK_W-1:0] decide_bank;
  list_t old_list;
  logic [SLOT_COUNT_W-1:0] slot_count;
  logic [USAGE_W-1:0] usage_column;
  logic [QUOTA_W-1:0] quota_column;
  logic [USAGE_W-1:0] held;
  logic [USAGE_W-1:0] free_shared;
  logic [THRESHOLD_W-1:0] threshold;
  logic unused_config;
  logic count_ok;
  logic quota_ok;
  logic reserve_ok;
  logic pool_ok;
  logic threshold_ok;
  logic bank_ok;
  logic slot_bad;
  logic decide_open;
  logic admit;
  logic refuse;
  logic quarantine;

  logic stage3_admit;
  logic stage3_refuse;
  logic stage3_late;
  logic stage3_quarantine;
  logic stage3_reserved;
  logic [BANK_W-1:0] stage3_bank;
  logic [COLUMN_W-1:0] stage3_column;
  record_t stage3_record;
  link_t stage3_link;
  slot_select_t stage3_select;
  logic [ENTRY_W-1:0] stage3_tail;
  logic [LIST_COUNT_W-1:0] stage3_count;
  logic stage3_was_empty;
  column_counts_t stage3_counts;
  logic [NUM_COLUMNS-1:0] stage3_drop;

  assign slot_view = index_bus.read_data;
  assign slot_error = index_bus.read_uncorrectable;
  assign decide_column = stage2.entry.column;
  assign decide_bank = stage2.bank;
  assign decide_open = stage2_valid && stage2.open;
  assign old_list = slot_view.list[decide_bank];

  always_comb begin
    slot_count   = '0;
    usage_column = '0;
    quota_column = '0;
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      slot_count = slot_count | (slot_view.column_count[column] & {SLOT_COUNT_W{column_hit[column]}});
      usage_column = usage_column | (usage[column] & {USAGE_W{column_hit[column]}});
      quota_column = quota_column | (active_config.quota[column] & {QUOTA_W{column_hit[column]}});
    end
  end

  assign threshold = active_config.threshold;
  assign unused_config = ^{
      active_config.latency, active_config.window_less_one, active_config.scrub_interval
  };

  assign held = usage_column - USAGE_W'(RESERVE);
  assign free_shared = pool_capacity - shared;

  assign count_ok = slot_count != SLOT_COUNT_W'(SLOT_COUNT_CAP);
  assign quota_ok = usage_column < quota_column;
  assign reserve_ok = usage_column < USAGE_W'(RESERVE);
  assign pool_ok = shared < pool_capacity;

  // threshold factor 2^(k-4) as a shift on one side of the compare
  always_comb begin
    if (threshold >= THRESHOLD_W'(THRESHOLD_UNITY)) begin
      threshold_ok = SCALED_W'(held) <
          (SCALED_W'(free_shared) << (threshold - THRESHOLD_W'(THRESHOLD_UNITY)));
    end else begin
      threshold_ok = (SCALED_W'(held) << (THRESHOLD_W'(THRESHOLD_UNITY) - threshold)) <
          SCALED_W'(free_shared);
    end
  end

  assign bank_ok = stage2.reserved && bank_in_service[decide_bank];
  assign slot_bad = slot_error.list[decide_bank] || slot_error.column_count;

  assign admit = decide_open && bank_ok && !slot_bad && count_ok && quota_ok &&
      (reserve_ok || (shared_trusted && pool_ok && threshold_ok));
  assign refuse = decide_open && !admit;
  assign quarantine = decide_open && stage2.reserved && slot_error.list[decide_bank];

  logic release_valid;
  logic [RELEASE_GROUP_W-1:0] release_group;
  logic [RELEASE_GROUP-1:0][SLOT_COUNT_W-1:0] release_amount;

  // Release sends each usage return a cycle ahead of its use, and this register keeps the
  // release signals off the shared-count path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_valid <= 1'b0;
    end else begin
      release_valid <= usage_bus.release_valid;
    end
  end

  always_ff @(posedge clk) begin
    release_group  <= usage_bus.release_group;
    release_amount <= usage_bus.release_amount;
  end

  khb_admission_usage u_usage (
      .clk(clk),
      .rst_n(rst_n),
      .increment(admit),
      .increment_hit(column_hit),
      .release_valid(release_valid),
      .release_group(release_group),
      .release_amount(release_amount),
      .reload_valid(audit_bus.reload_valid),
      .reload_column(audit_bus.reload_column),
      .reload_value(audit_bus.reload_value),
      .usage(usage),
      .shared(shared),
      .shared_trusted(shared_trusted),
      .untrusted_ahead(untrusted_ahead),
      .corrected(state_corrected),
      .uncorrectable(state_uncorrectable)
  );

  // pool shrinks by one bank for every bank out of service
  logic [BANK_W:0] banks_out;
  logic [USAGE_W-1:0] capacity_now;

  always_comb begin
    banks_out = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      banks_out = banks_out + (BANK_W + 1)'(!bank_in_service[bank]);
    end
    if (int'(banks_out) * BANK_DEPTH >= POOL) begin
      capacity_now = '0;
    end else begin
      capacity_now = USAGE_W'(POOL - int'(banks_out) * BANK_DEPTH);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pool_capacity <= USAGE_W'(POOL);
    end else begin
      pool_capacity <= capacity_now;
    end
  end

  // usage returns on the way to a decision
  logic [NUM_COLUMNS-1:0] returning_now;
  logic [NUM_COLUMNS-1:0] returning_next;
  logic returning_any_now;
  logic returning_any_next;

  always_comb begin
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      returning_now[column] = release_valid &&
          int'(release_group) == column / RELEASE_GROUP &&
          release_amount[column%RELEASE_GROUP] != '0;
      returning_next[column] = usage_bus.release_valid &&
          int'(usage_bus.release_group) == column / RELEASE_GROUP &&
          usage_bus.release_amount[column%RELEASE_GROUP] != '0;
    end
  end

  assign returning_any_now  = release_valid && release_amount != '0;
  assign returning_any_next = usage_bus.release_valid && usage_bus.release_amount != '0;

  logic reload_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reload_before <= 1'b0;
    end else begin
      reload_before <= audit_bus.reload_valid;
    end
  end

  // Threshold limit on usage, formed once on the shared side. With f = free - 1 and
  // m = |k - 4|, held(c) passes exactly when held(c) <= f >> m for k < 4, or when
  // held(c) <= f << m with m ones shifted in for k >= 4.
  logic [USAGE_W-1:0] free_less_one;
  logic [SCALED_W-1:0] held_limit;
  logic [SCALED_W:0] usage_limit;
  logic pool_full;

  assign free_less_one = capacity_now + ~shared;
  assign pool_full = shared >= capacity_now;

  always_comb begin
    if (threshold >= THRESHOLD_W'(THRESHOLD_UNITY)) begin
      held_limit = ~(~SCALED_W'(free_less_one) << (threshold - THRESHOLD_W'(THRESHOLD_UNITY)));
    end else begin
      held_limit = SCALED_W'(free_less_one) >> (THRESHOLD_W'(THRESHOLD_UNITY) - threshold);
    end
  end

  assign usage_limit = (SCALED_W + 1)'(held_limit) + (SCALED_W + 1)'(RESERVE);

  // Refusals known from the counts of this cycle, for the take in the next. A usage return or
  // audit reload that reaches the decision of that take can admit the record, so none may be
  // on its way. Those that start in the take cycle itself are checked at the take.
  logic [NUM_COLUMNS-1:0] column_refusal;
  logic [NUM_COLUMNS-1:0] pool_refusal;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      column_refusal <= '0;
      pool_refusal   <= '0;
    end else begin
      for (int column = 0; column < NUM_COLUMNS; column++) begin
        column_refusal[column] <= !returning_now[column] && !returning_next[column] &&
            !reload_before && !audit_bus.reload_valid &&
            (usage[column] >= active_config.quota[column] ||
            (usage[column] >= USAGE_W'(RESERVE) && (untrusted_ahead || capacity_now == '0)));
        pool_refusal[column] <= !returning_any_now && !returning_any_next &&
            !reload_before && !audit_bus.reload_valid && shared_trusted &&
            usage[column] >= USAGE_W'(RESERVE) &&
            (pool_full || (SCALED_W + 1)'(usage[column]) > usage_limit);
      end
    end
  end

  // count cap reached, noted per column with its crossing
  logic cap_reached;
  logic [NUM_COLUMNS-1:0] cap_noted;
  logic [NUM_COLUMNS-1:0][CROSSING_W-1:0] cap_slot;
  logic [NUM_COLUMNS-1:0] cap_match;
  logic [CROSSING_W-1:0] next_crossing;

  assign next_crossing = write_pointer + 1'b1;
  assign cap_reached = decide_open && !slot_error.column_count &&
      (!count_ok || (admit && slot_count == SLOT_COUNT_W'(SLOT_COUNT_CAP - 1)));

  // A note is dropped in the last phase before its slot becomes the write crossing again, so it
  // never meets a record of the new crossing.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_noted <= '0;
    end else begin
      for (int column = 0; column < NUM_COLUMNS; column++) begin
        if (cap_reached && column_hit[column]) begin
          cap_noted[column] <= 1'b1;
        end else if (phase == LAST_PHASE && cap_slot[column] == next_crossing) begin
          cap_noted[column] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      if (cap_reached && column_hit[column]) begin
        cap_slot[column] <= stage2.entry.record.stamp;
      end
    end
  end

  always_comb begin
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      cap_match[column] = cap_noted[column] && cap_slot[column] == offered.record.stamp;
      entry_needless[column] = cap_match[column] || (!audit_bus.reload_valid &&
          ((column_refusal[column] && !returning_next[column]) ||
          (pool_refusal[column] && !returning_any_next)));
    end
  end

  // slot update for the write stage
  slot_select_t   decide_select;
  column_counts_t counts_next;

  always_comb begin
    decide_select = '0;
    if (admit) begin
      decide_select.list[decide_bank] = 1'b1;
      decide_select.column_count = 1'b1;
    end else if (refuse && !slot_error.drop_mask) begin
      decide_select.drop_mask = 1'b1;
    end
  end

  always_comb begin
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      counts_next[column] = column_hit[column] ? slot_count + 1'b1 : slot_view.column_count[column];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage3_admit <= 1'b0;
      stage3_refuse <= 1'b0;
      stage3_late <= 1'b0;
      stage3_quarantine <= 1'b0;
      stage3_reserved <= 1'b0;
      stage3_select <= '0;
    end else begin
      stage3_admit <= admit;
      stage3_refuse <= refuse;
      stage3_late <= stage2_valid && !stage2.open;
      stage3_quarantine <= quarantine;
      stage3_reserved <= stage2_valid && stage2.reserved;
      stage3_select <= decide_select;
    end
  end

  always_ff @(posedge clk) begin
    stage3_bank <= decide_bank;
    stage3_column <= decide_column;
    stage3_record <= stage2.entry.record;
    stage3_link <= '{next: old_list.head, column: decide_column};
    stage3_tail <= old_list.tail;
    stage3_count <= old_list.count + 1'b1;
    stage3_was_empty <= old_list.count == '0;
    stage3_counts <= counts_next;
    stage3_drop <= slot_view.drop_mask | column_hit;
  end

  // index write and bank append, three cycles after the take
  logic [ENTRY_W-1:0] new_entry;
  list_t new_list;
  logic [CROSSING_W-1:0] stage3_slot;

  assign stage3_slot = stage3_record.stamp;
  assign new_entry = bank_prefetch_entry[stage3_bank];
  assign new_list = '{
          head: new_entry,
          tail: stage3_was_empty ? new_entry : stage3_tail,
          count: stage3_count
      };

  assign index_write_request = |stage3_select;
  assign index_bus.write_request = index_write_request;
  assign index_bus.write_slot = stage3_slot;
  assign index_bus.write_select = stage3_select;
  assign index_bus.write_data = '{
          list: {NUM_BANKS{new_list}},
          column_count: stage3_counts,
          drop_mask: stage3_drop
      };

  always_comb begin
    append_valid = '0;
    quarantine_request = '0;
    append_valid[stage3_bank] = stage3_admit;
    quarantine_request[stage3_bank] = stage3_quarantine;
  end

  assign append_record = stage3_record;
  assign append_link   = stage3_link;

  // reservations end at the write stage, appended or not
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        reserved[bank] <= reserved[bank]
            + PREFETCH_W'(take && bank_grant[bank])
            - PREFETCH_W'(stage3_reserved && stage3_bank == BANK_W'(bank));
      end
    end
  end

  // accounting audit
  assign audit_bus.usage = usage;
  assign audit_bus.shared = shared;
  assign audit_bus.prefetch_count = bank_prefetch_count;
  assign audit_bus.take = stage3_admit;
  assign audit_bus.take_column = stage3_column;
  assign audit_bus.take_bank = stage3_bank;
  assign audit_bus.take_slot = stage3_slot;

  always_comb begin
    refused = '0;
    late = '0;
    refused[stage3_column] = stage3_refuse;
    late[stage3_column] = stage3_late;
  end

endmodule
