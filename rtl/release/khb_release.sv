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

  logic [CROSSING_W-1:0] settled_trigger;
  logic [CROSSING_W-1:0] closed_limit;
  logic closed;
  logic gate_open;
  logic busy;
  logic start;
  logic skip;

  // release pipeline, one flag per cycle after the granted read
  logic read_wait;
  logic data_stage;
  logic clear_stage;
  logic [CROSSING_W-1:0] read_crossing;
  logic [CROSSING_W-1:0] clear_crossing;

  // slot contents, captured with the read data
  list_t [NUM_BANKS-1:0] lists;
  column_counts_t counts;
  logic counts_lost;
  logic [NUM_BANKS-1:0] splice_wanted;
  logic [NUM_BANKS-1:0] quarantine_wanted;

  // banks
  logic [NUM_BANKS-1:0] bank_quarantined;
  logic [NUM_BANKS-1:0] splice_ready;
  logic [NUM_BANKS-1:0] splice_pending;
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

  // The expiry pointer moves with the clear write, so a new read waits for that stage and for
  // every splice of the previous release. Releases are then four cycles apart, which is also
  // the length of one usage return.
  assign busy = read_wait || data_stage || clear_stage || (|splice_pending);

  assign index_bus.read_request = ready && closed && gate_open && !busy;
  assign index_bus.read_slot = time_bus.expiry_ptr;
  assign start = index_bus.read_request && index_bus.read_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_wait   <= 1'b0;
      data_stage  <= 1'b0;
      clear_stage <= 1'b0;
    end else begin
      read_wait   <= start;
      data_stage  <= read_wait;
      clear_stage <= data_stage;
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

  // capture the slot
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      quarantine_wanted[bank] = index_bus.read_uncorrectable.list[bank];
      splice_wanted[bank] = !index_bus.read_uncorrectable.list[bank] &&
          !bank_quarantined[bank] && index_bus.read_data.list[bank].count != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (data_stage) begin
      lists <= index_bus.read_data.list;
      counts <= index_bus.read_data.column_count;
      counts_lost <= index_bus.read_uncorrectable.column_count;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      splice_pending   <= '0;
      quarantine_pulse <= '0;
    end else begin
      quarantine_pulse <= data_stage ? quarantine_wanted : '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (data_stage && splice_wanted[bank]) begin
          splice_pending[bank] <= 1'b1;
        end else if (splice_ready[bank]) begin
          splice_pending[bank] <= 1'b0;
        end
      end
    end
  end

  assign splice_list = lists;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign bank_quarantined[bank] = bank_bus[bank].quarantined;
    assign splice_ready[bank] = bank_bus[bank].splice_ready;
    assign bank_bus[bank].splice_valid = splice_pending[bank];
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
    end else if (data_stage) begin
      usage_active <= !index_bus.read_uncorrectable.column_count;
      usage_group  <= '0;
    end else if (usage_active) begin
      usage_active <= usage_group != RELEASE_GROUP_W'(RELEASE_GROUPS - 1);
      usage_group  <= usage_group + 1'b1;
    end
  end

  // A decision can see the first usage group from a take in the read data cycle, before the
  // splice is registered, so the banks of that slot count as coming from that cycle.
  assign usage_bus.splice_coming = splice_pending | (data_stage ? splice_wanted : '0);

  // Admission registers the return, so each group goes out one cycle ahead. The first group
  // comes straight from the read data.
  logic [RELEASE_GROUP_W-1:0] ahead_group;
  logic [RELEASE_GROUP-1:0][SLOT_COUNT_W-1:0] applied_amount;

  assign ahead_group = data_stage ? '0 : usage_group + 1'b1;
  assign usage_bus.release_valid = data_stage ? !index_bus.read_uncorrectable.column_count :
      usage_active && usage_group != RELEASE_GROUP_W'(RELEASE_GROUPS - 1);
  assign usage_bus.release_group = ahead_group;

  always_comb begin
    for (int column = 0; column < RELEASE_GROUP; column++) begin
      usage_bus.release_amount[column] = data_stage ? index_bus.read_data.column_count[column] :
          counts[int'(ahead_group)*RELEASE_GROUP+column];
      applied_amount[column] = counts[int'(usage_group)*RELEASE_GROUP+column];
    end
  end

  // accounting audit
  assign audit_bus.release_clear = clear_stage;
  assign audit_bus.release_slot  = clear_crossing;
  assign audit_bus.release_lost  = counts_lost;
  assign audit_bus.return_valid  = usage_active;
  assign audit_bus.return_group  = usage_group;
  assign audit_bus.return_amount = applied_amount;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_audit
    assign audit_bus.release_list_count[bank] = lists[bank].count;
    assign audit_bus.splice_count[bank] = splice_pending[bank] ? lists[bank].count : '0;
  end

endmodule
