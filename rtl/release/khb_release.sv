module khb_release
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ready,
    khb_timebase_if.releaser time_bus,
    khb_index_if.client index_bus,
    khb_bank_if.releaser bank_bus[NUM_BANKS],
    khb_usage_if.releaser usage_bus,
    khb_audit_if.releaser audit_bus,
    khb_gate_if.releaser gate_bus
);

  localparam logic [RELEASE_GROUP_W-1:0] LAST_GROUP = RELEASE_GROUP_W'(RELEASE_GROUPS - 1);
  localparam logic [PHASE_W-1:0] RETURN_PHASE = PHASE_W'(3);

  logic [CROSSING_W-1:0] settled_trigger;
  logic [CROSSING_W-1:0] closed_limit;
  logic closed;
  logic gate_open;
  logic hold_open;
  logic due;
  logic busy;
  logic start;
  logic skip;

  // release pipeline, one flag per cycle after the granted read
  logic read_wait;
  logic data_stage;
  logic clear_stage;
  logic holding;
  logic [CROSSING_W-1:0] read_crossing;
  logic [CROSSING_W-1:0] clear_crossing;

  // held return
  logic [1:0] start_older;
  logic started_recently;
  logic return_stage;
  logic return_after;
  logic usage_busy;
  logic [RUN_INDEX_W:0] held_count;

  // slot contents, captured with the read data or the held word
  logic load;
  list_t [NUM_BANKS-1:0] load_lists;
  logic [NUM_BANKS-1:0] load_lists_bad;
  column_counts_t load_counts;
  logic load_counts_bad;
  list_t [NUM_BANKS-1:0] lists;
  list_t [NUM_BANKS-1:0] return_lists;
  column_counts_t counts;
  logic counts_lost;
  logic [NUM_BANKS-1:0] splice_wanted;
  logic [NUM_BANKS-1:0] return_wanted;
  logic [NUM_BANKS-1:0] quarantine_wanted;

  // banks, with the splices of a release and of a held return kept apart
  logic [NUM_BANKS-1:0] bank_quarantined;
  logic [NUM_BANKS-1:0] splice_ready;
  logic [NUM_BANKS-1:0] splice_pending;
  logic [NUM_BANKS-1:0] return_pending;
  logic [NUM_BANKS-1:0] return_first;
  logic [NUM_BANKS-1:0] return_offered;
  logic [NUM_BANKS-1:0] splice_accepted;
  logic [NUM_BANKS-1:0] return_accepted;
  logic [NUM_BANKS-1:0] splice_valid;
  list_t [NUM_BANKS-1:0] splice_list;
  logic [NUM_BANKS-1:0] quarantine_pulse;

  // usage return
  logic usage_active;
  logic [RELEASE_GROUP_W-1:0] usage_group;

  // trigger pointer as of the latest settle phase
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled_trigger <= CROSSING_W'(NUM_SLOTS - 1);
    end else if (time_bus.settle) begin
      settled_trigger <= time_bus.trigger_ptr;
    end
  end

  assign closed_limit = time_bus.settle ? time_bus.trigger_ptr : settled_trigger;

  // expiry is the release candidate, so its own offset is zero
  assign closed = crossing_offset(closed_limit, time_bus.expiry_ptr) != '0;
  assign gate_open = gate_bus.release_ready && gate_bus.release_crossing == time_bus.expiry_ptr;
  assign hold_open = gate_bus.release_hold && gate_bus.release_crossing == time_bus.expiry_ptr;
  assign due = ready && closed && (gate_open || hold_open);

  // The expiry pointer moves with the clear write, so a new read waits for that stage and for
  // every splice of the previous release. Releases are then four cycles apart, which is also
  // the length of one usage return. No release starts in the cycle of a held return or the
  // cycle after it, whose usage groups would meet those of the return.
  assign busy = read_wait || data_stage || clear_stage || return_stage || return_after ||
      (|splice_pending);

  assign index_bus.read_request = due && !busy;
  assign index_bus.read_slot = time_bus.expiry_ptr;
  assign start = index_bus.read_request && index_bus.read_grant;

  // a crossing whose copy is still running is held
  assign gate_bus.hold_taken = start && !gate_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_wait   <= 1'b0;
      data_stage  <= 1'b0;
      clear_stage <= 1'b0;
      holding     <= 1'b0;
    end else begin
      read_wait   <= start;
      data_stage  <= read_wait;
      clear_stage <= data_stage;
      if (start) begin
        holding <= !gate_open;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_older <= '0;
    end else begin
      start_older <= {start_older[0], clear_stage};
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      read_crossing <= time_bus.expiry_ptr;
    end
    if (data_stage) begin
      clear_crossing <= read_crossing;
    end
  end

  // A held return has no read, so its usage groups come two cycles ahead of those of a
  // release started in the same cycle. It goes in phase 3 when no release started in the five
  // cycles before, which leaves the settle phase to a release. It does not wait for a release
  // due in phase 3, because a take in that cycle already counts the lists of the return as
  // free entries and so decides whether release gets the index.
  assign started_recently = read_wait || data_stage || clear_stage || (|start_older);
  assign usage_busy = usage_active && usage_group != LAST_GROUP;
  assign return_stage = ready && gate_bus.held_valid && time_bus.phase == RETURN_PHASE &&
      !started_recently;
  assign gate_bus.held_ready = return_stage;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_after <= 1'b0;
      held_count   <= '0;
    end else begin
      return_after <= return_stage;
      if (gate_bus.hold_taken) begin
        held_count <= held_count + 1'b1;
      end else if (return_stage) begin
        held_count <= held_count - 1'b1;
      end
    end
  end

  // capture the slot
  assign load = (data_stage && !holding) || return_stage;
  assign load_lists = return_stage ? gate_bus.held_list : index_bus.read_data.list;
  assign load_lists_bad = return_stage ? gate_bus.held_list_bad : index_bus.read_uncorrectable.list;
  assign load_counts = return_stage ? gate_bus.held_counts : index_bus.read_data.column_count;
  assign load_counts_bad = return_stage ? gate_bus.held_counts_bad :
      index_bus.read_uncorrectable.column_count;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      logic spliced;
      spliced = !load_lists_bad[bank] && !bank_quarantined[bank] && load_lists[bank].count != '0;
      quarantine_wanted[bank] = (data_stage || return_stage) && load_lists_bad[bank];
      splice_wanted[bank] = data_stage && !holding && spliced;
      return_wanted[bank] = return_stage && spliced;
    end
  end

  always_ff @(posedge clk) begin
    if (data_stage) begin
      lists <= load_lists;
    end
    if (return_stage) begin
      return_lists <= load_lists;
    end
    if (data_stage || return_stage) begin
      counts <= load_counts;
      counts_lost <= load_counts_bad;
    end
  end

  // A bank can hold a splice back for several cycles behind a run of appends, so the splices
  // of a held return may still wait when the settle-phase release reads its slot. The older
  // of the two goes first and keeps the port until the bank takes it.
  assign return_offered  = return_pending & (return_first | ~splice_pending);
  assign splice_accepted = splice_pending & ~return_offered & splice_ready;
  assign return_accepted = return_offered & splice_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      splice_pending   <= '0;
      return_pending   <= '0;
      return_first     <= '0;
      quarantine_pulse <= '0;
    end else begin
      quarantine_pulse <= quarantine_wanted;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (splice_wanted[bank]) begin
          splice_pending[bank] <= 1'b1;
          return_first[bank]   <= return_pending[bank] && !return_accepted[bank];
        end else if (splice_accepted[bank]) begin
          splice_pending[bank] <= 1'b0;
        end
        if (return_wanted[bank]) begin
          return_pending[bank] <= 1'b1;
          return_first[bank]   <= !splice_pending[bank] || splice_accepted[bank];
        end else if (return_accepted[bank]) begin
          return_pending[bank] <= 1'b0;
        end
      end
    end
  end

  assign splice_valid = splice_pending | return_pending;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign splice_list[bank] = return_offered[bank] ? return_lists[bank] : lists[bank];
    assign bank_quarantined[bank] = bank_bus[bank].quarantined;
    assign splice_ready[bank] = bank_bus[bank].splice_ready;
    assign bank_bus[bank].splice_valid = splice_valid[bank];
    assign bank_bus[bank].splice_list = splice_list[bank];
    assign bank_bus[bank].release_quarantine = quarantine_pulse[bank];
  end

  // clear the slot three cycles after the read
  assign index_bus.write_request = clear_stage;
  assign index_bus.write_slot = clear_crossing;
  assign index_bus.write_select = '1;
  assign index_bus.write_data = '0;

  // Before ready nothing can have been admitted and the index clears every slot, so the expiry
  // pointer follows the trigger pointer without reads. This avoids a backlog of empty releases
  // that would otherwise compete with admission for index cycles after ready rises.
  assign skip = !ready && closed;
  assign time_bus.expiry_advance = clear_stage || skip;

  // column counts back to admission, one group per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      usage_active <= 1'b0;
      usage_group  <= '0;
    end else if (load) begin
      usage_active <= !load_counts_bad;
      usage_group  <= '0;
    end else if (usage_active) begin
      usage_active <= usage_group != LAST_GROUP;
      usage_group  <= usage_group + 1'b1;
    end
  end

  // A decision can see the first usage group from a take in the load cycle, before the splice
  // is registered, so the banks of that slot count as coming from that cycle.
  assign usage_bus.splice_coming = splice_pending | return_pending | splice_wanted | return_wanted;

  // Admission registers the return, so each group goes out one cycle ahead. The first group
  // comes straight from the read data or the held word.
  logic [RELEASE_GROUP_W-1:0] ahead_group;
  logic [RELEASE_GROUP-1:0][SLOT_COUNT_W-1:0] applied_amount;

  assign ahead_group = load ? '0 : usage_group + 1'b1;
  assign usage_bus.release_valid = load ? !load_counts_bad : usage_busy;
  assign usage_bus.release_group = ahead_group;

  always_comb begin
    for (int column = 0; column < RELEASE_GROUP; column++) begin
      usage_bus.release_amount[column] = load ? load_counts[column] :
          counts[int'(ahead_group)*RELEASE_GROUP+column];
      applied_amount[column] = counts[int'(usage_group)*RELEASE_GROUP+column];
    end
  end

  // accounting audit
  assign audit_bus.release_clear = clear_stage;
  assign audit_bus.release_slot  = clear_crossing;
  assign audit_bus.release_lost  = counts_lost;
  assign audit_bus.held_count    = held_count;
  assign audit_bus.held_return   = return_stage;
  assign audit_bus.return_valid  = usage_active;
  assign audit_bus.return_group  = usage_group;
  assign audit_bus.return_amount = applied_amount;

  // Two lists of one bank wait together only behind appends, which take entries outside both,
  // so their sum stays below the bank depth and fits the count.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_audit
    assign audit_bus.release_list_count[bank] = lists[bank].count;
    assign audit_bus.splice_count[bank] = (splice_pending[bank] ? lists[bank].count : '0) +
        (return_pending[bank] ? return_lists[bank].count : '0);
  end

endmodule
