module khb_entry_proof
  import khb_pkg::*;
#(
    parameter bit SCRUB = 1'b0,
    parameter bit DIRECTED = 1'b0,
    parameter bit HOLD = 1'b0,
    localparam int RUN_POINTER_W = RUN_INDEX_W + 1,
    localparam int HOLD_TAG_W = 3,
    localparam int BUFFER_POINTER_W = EVENT_INDEX_W + 1,
    localparam int RUN_SLOTS = 4,
    localparam int RUN_SLOT_W = $clog2(RUN_SLOTS)
) (
    input logic clk,
    input logic record_valid,
    input logic [COLUMN_W-1:0] record_column,
    input logic [CROSSING_W-1:0] record_stamp,

    // a trigger asks for a run of one crossing
    input logic create_valid,
    input logic [CROSSING_W-1:0] create_crossing,

    // the copy of the expiry crossing has reached its slot deadline
    input logic deadline_choice,

    // entry followed by the ghost, fixed at reset
    input logic [ BANK_W-1:0] tracked_bank_choice,
    input logic [ENTRY_W-1:0] tracked_entry_choice
);

  // reset in the first cycle
  logic initialized;
  logic rst_n;

  initial initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  assign rst_n = initialized;

  // Configuration and record contents are fixed to keep the unrolled proof small. Neither
  // steers where an entry goes, and the shortest latency gives the shortest write-to-release
  // cycle.
  config_t active_config;
  column_record_t record_data;

  assign active_config = '{
          latency: CROSSING_W'(LATENCY_MIN),
          window_less_one: '0,
          threshold: THRESHOLD_W'(THRESHOLD_RESET),
          quota: {NUM_COLUMNS{QUOTA_W'(QUOTA_RESET)}},
          scrub_interval: '0
      };
  assign record_data = '{column: record_column, record: '{stamp: record_stamp, default: '0}};

  // entry followed by the ghost, fixed at reset
  logic [ BANK_W-1:0] tracked_bank;
  logic [ENTRY_W-1:0] tracked_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_bank  <= tracked_bank_choice;
      tracked_entry <= tracked_entry_choice;
    end
  end

  // units under proof
  logic ready;
  logic record_sent;
  logic run_create;
  logic [PHASE_W-1:0] phase;
  logic [CROSSING_W-1:0] write_ptr;
  logic [CROSSING_W-1:0] trigger_ptr;
  logic [CROSSING_W-1:0] expiry_ptr;
  logic release_ready;
  logic release_hold;
  logic hold_taken;
  logic finish_held;
  logic held_valid;
  logic held_ready;
  logic [CROSSING_W-1:0] closed_limit;
  logic [RUN_POINTER_W-1:0] run_head;
  logic [RUN_POINTER_W-1:0] copy_run;
  logic [RUN_POINTER_W-1:0] fetch_run;
  logic [CROSSING_W-1:0] fetch_crossing;
  logic [RUN_INDEX_W-1:0] stage_index;
  logic [CROSSING_W-1:0] stage_crossing;
  logic run_done;
  logic [BUFFER_POINTER_W-1:0] buffer_head;

  khb_proof_harness #(
      .TRIPLICATE(1'b1)
  ) u_harness (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .latency_next(CROSSING_W'(LATENCY_MIN)),
      .phase(phase),
      .write_ptr(write_ptr),
      .trigger_ptr(trigger_ptr),
      .expiry_ptr(expiry_ptr),
      .pointer_disagree(),
      .active_config(active_config),
      .record_valid(record_sent),
      .record_data(record_data),
      .record_ready(),
      .refused(),
      .late(),
      .walkers_enabled(SCRUB),
      .usage_reload_valid(1'b0),
      .usage_reload_column('0),
      .usage_reload_value('0),
      .release_ready(release_ready),
      .release_hold(release_hold),
      .release_crossing(expiry_ptr),
      .hold_taken(hold_taken),
      .finish_held(finish_held),
      .held_valid(held_valid),
      .held_ready(held_ready),
      .closed_limit(closed_limit),
      .run_head(run_head),
      .copy_index(copy_run[RUN_INDEX_W-1:0]),
      .fetch_run(fetch_run),
      .fetch_crossing(fetch_crossing),
      .fetch_cap_code('0),
      .stage_index(stage_index),
      .stage_crossing(stage_crossing),
      .stage_cap_code('0),
      .run_done(run_done),
      .run_start(),
      .next_run_start(),
      .buffer_tail(buffer_head),
      .buffer_head(buffer_head),
      .buffer_write(),
      .buffer_write_address(),
      .buffer_write_codeword(),
      .run_write(),
      .run_write_address(),
      .run_write_codeword(),
      .run_cap_drop(),
      .store_corrected(),
      .store_uncorrectable(),
      .bank_quarantined(),
      .bank_free_count(),
      .data_corrected(),
      .data_uncorrectable(),
      .link_corrected(),
      .link_uncorrectable(),
      .state_corrected(),
      .state_uncorrectable(),
      .admission_state_corrected(),
      .admission_state_uncorrectable(),
      .index_corrected(),
      .index_uncorrectable()
  );

  // trigger pointer as of the latest settle phase, as in the matcher
  logic [CROSSING_W-1:0] settled_trigger;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled_trigger <= CROSSING_W'(NUM_SLOTS - 1);
    end else if (phase == PHASE_W'(SETTLE_PHASE)) begin
      settled_trigger <= trigger_ptr;
    end
  end

  assign closed_limit = phase == PHASE_W'(SETTLE_PHASE) ? trigger_ptr : settled_trigger;

  // run table
  // Runs are made in crossing order for crossings from the trigger pointer to three crossings
  // past it, which is what the matcher does for windows of up to four crossings. The event
  // buffer is drained at once.
  logic [RUN_SLOTS-1:0][CROSSING_W-1:0] run_crossing;
  logic [CROSSING_W-1:0] newest_crossing;
  logic newest_valid;
  logic [CROSSING_W-1:0] create_offset;
  logic [CROSSING_W-1:0] trigger_offset;
  logic [CROSSING_W-1:0] write_offset;
  logic [CROSSING_W-1:0] newest_offset;

  assign create_offset  = crossing_offset(create_crossing, expiry_ptr);
  assign trigger_offset = crossing_offset(trigger_ptr, expiry_ptr);
  assign write_offset   = crossing_offset(write_ptr, expiry_ptr);
  assign newest_offset  = crossing_offset(newest_crossing, expiry_ptr);

  // ready one cycle earlier, which pins the start state of the tasks that begin at ready
  logic ready_previous;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_previous <= 1'b0;
    end else begin
      ready_previous <= ready;
    end
  end

  // Records and run requests are gated by ready rather than assumed away before it, so that the
  // state at the rise of ready can be simulated with every input unknown.
  assign record_sent = record_valid && ready;
  assign run_create  = create_valid && ready;

  // records of two columns for the open crossing
  // Records come only in the first and the last cycle of a crossing. This keeps the unrolled
  // proof small and still puts a record on each side of the boundary.
  always_comb begin
    if (record_sent) begin
      assume (record_column < COLUMN_W'(2));
      assume (phase == '0 || phase == PHASE_W'(PHASES - 1));
      assume (record_stamp == write_ptr);
    end
  end

  always_comb begin
    if (run_create) begin
      assume (run_head - copy_run < RUN_POINTER_W'(RUN_SLOTS));
      assume (create_offset >= trigger_offset);
      assume (create_offset <= trigger_offset + CROSSING_W'(WINDOW_MAX - 1));
      assume (create_offset <= write_offset);
      assume (!newest_valid || newest_offset > write_offset || create_offset > newest_offset);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_head <= '0;
      copy_run <= '0;
      newest_valid <= 1'b0;
    end else begin
      if (run_create) begin
        run_head <= run_head + 1'b1;
        newest_valid <= 1'b1;
        newest_crossing <= create_crossing;
        run_crossing[run_head[RUN_SLOT_W-1:0]] <= create_crossing;
      end
      if (run_done) begin
        copy_run <= copy_run + 1'b1;
      end
    end
  end

  assign fetch_crossing = run_crossing[fetch_run[RUN_SLOT_W-1:0]];
  assign stage_crossing = run_crossing[stage_index[RUN_SLOT_W-1:0]];

  // gate of the matcher
  // Runs from copy_run up to gate_run are held, and the oldest run that is not held decides the
  // gate. The slot deadline is a free input, because at the proof size it lies 28 crossings
  // after the write, far past the depth. A hold can therefore come in any cycle after the slot
  // read of the run has been granted.
  logic [RUN_POINTER_W-1:0] gate_run;
  logic [RUN_POINTER_W-1:0] held_count;
  logic gate_pending;
  logic gate_fetched;
  logic [CROSSING_W-1:0] gate_crossing;
  logic gate_at_expiry;

  assign gate_pending = gate_run != run_head;
  assign gate_fetched = gate_run != fetch_run;
  assign gate_crossing = run_crossing[gate_run[RUN_SLOT_W-1:0]];
  assign gate_at_expiry = gate_pending && gate_crossing == expiry_ptr;
  assign release_ready = !gate_at_expiry;
  assign release_hold = gate_at_expiry && gate_fetched && deadline_choice;
  assign finish_held = held_count != '0 || hold_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_count <= '0;
      gate_run   <= '0;
    end else begin
      if (hold_taken && !(run_done && finish_held)) begin
        held_count <= held_count + 1'b1;
      end else if (!hold_taken && run_done && finish_held) begin
        held_count <= held_count - 1'b1;
      end
      if (hold_taken || (run_done && !finish_held)) begin
        gate_run <= gate_run + 1'b1;
      end
    end
  end

  // link ram without write-backs
  // The task cuts the enable of each link ram and it is rebuilt here without the write-back
  // cycles, because carrying every stored word through the scrub pipeline stalls the unrolled
  // proof. scrub_writeback, bank_ports and secded_upset prove that a write-back rewrites the
  // stored codeword, and the read register keeps its value in a write cycle anyway.
  if (SCRUB) begin : g_scrub
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      always_comb begin
        assume (u_harness.g_bank[bank].u_bank.link_enable ==
                (u_harness.g_bank[bank].u_bank.splice_link_write ||
                 u_harness.g_bank[bank].u_bank.append_grant ||
                 u_harness.g_bank[bank].u_bank.read_grant ||
                 u_harness.g_bank[bank].u_bank.pop_grant ||
                 u_harness.g_bank[bank].u_bank.sweep_grant ||
                 u_harness.g_bank[bank].u_bank.scrub_link_grant));
      end
    end
  end

  // operations of the followed bank
  logic [NUM_BANKS-1:0] append_valid;
  logic [NUM_BANKS-1:0][ENTRY_W-1:0] append_entry;
  logic [NUM_BANKS-1:0][1:0] prefetch_count;
  record_t [NUM_BANKS-1:0] append_record;
  logic [NUM_BANKS-1:0] pop_grant;
  logic [NUM_BANKS-1:0][ENTRY_W-1:0] pop_entry;
  logic [NUM_BANKS-1:0] splice_grant;
  list_t [NUM_BANKS-1:0] splice_list;
  logic [NUM_BANKS-1:0] sweeping;
  logic [NUM_BANKS-1:0] read_valid;
  logic [NUM_BANKS-1:0][ENTRY_W-1:0] read_entry;
  logic [NUM_BANKS-1:0] writeback_grant;
  logic [NUM_BANKS-1:0][ENTRY_W-1:0] writeback_entry;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign append_valid[bank] = u_harness.bank_bus[bank].append_valid;
    assign append_entry[bank] = u_harness.bank_bus[bank].prefetch_entry;
    assign prefetch_count[bank] = u_harness.bank_bus[bank].prefetch_count;
    assign append_record[bank] = u_harness.bank_bus[bank].append_record;
    assign pop_grant[bank] = u_harness.g_bank[bank].u_bank.pop_grant;
    assign pop_entry[bank] = u_harness.g_bank[bank].u_bank.pop_entry;
    assign splice_grant[bank] = u_harness.g_bank[bank].u_bank.splice_grant;
    assign splice_list[bank] = u_harness.g_bank[bank].u_bank.splice_list;
    assign sweeping[bank] = u_harness.bank_bus[bank].sweeping;
    assign read_valid[bank] = u_harness.bank_read_valid[bank];
    assign read_entry[bank] = u_harness.bank_read_entry[bank];
    assign writeback_grant[bank] = u_harness.g_bank[bank].u_bank.writeback_link_grant;
    assign writeback_entry[bank] = u_harness.g_bank[bank].u_bank.writeback_link_entry;
  end

  logic tracked_append;
  logic tracked_pop;
  logic tracked_splice;
  logic tracked_end_spliced;
  logic tracked_read;
  logic [CROSSING_W-1:0] splice_crossing;
  logic walk_start;
  logic walk_end;
  logic [CROSSING_W-1:0] walk_start_crossing;

  assign splice_crossing = u_harness.u_release.clear_crossing;
  assign walk_start = u_harness.u_reader.slot_load;
  assign walk_end = u_harness.u_reader.issue_retire;

  // runs are walked in the order in which they were made
  logic [RUN_POINTER_W-1:0] walk_run;
  logic [CROSSING_W-1:0] walk_crossing;

  assign walk_start_crossing = run_crossing[walk_run[RUN_SLOT_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_run <= '0;
    end else if (walk_start) begin
      walk_run <= walk_run + 1'b1;
      walk_crossing <= walk_start_crossing;
    end
  end

  // holds and held returns in order
  // The splice of a held return can wait behind appends while the next release splices, so a
  // splice of the followed bank belongs to the return only if it is of the list that the return
  // took and has not spliced yet.
  logic [HOLD_TAG_W-1:0] hold_tag_next;
  logic [HOLD_TAG_W-1:0] return_tag_next;
  logic [HOLD_TAG_W-1:0] return_tag;
  logic held_return;
  logic return_open;
  list_t return_list;
  logic splice_returned;

  assign held_return = held_valid && held_ready;
  assign splice_returned = return_open && splice_list[tracked_bank] == return_list;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_tag_next <= '0;
      return_tag_next <= '0;
      return_open <= 1'b0;
    end else begin
      if (hold_taken) begin
        hold_tag_next <= hold_tag_next + 1'b1;
      end
      if (held_return) begin
        return_tag_next <= return_tag_next + 1'b1;
        return_tag <= return_tag_next;
        return_list <= u_harness.gate_bus.held_list[tracked_bank];
        return_open <= !u_harness.gate_bus.held_list_bad[tracked_bank] &&
            u_harness.gate_bus.held_list[tracked_bank].count != '0;
      end else if (splice_grant[tracked_bank] && splice_returned) begin
        return_open <= 1'b0;
      end
    end
  end

  // ghost owner of the followed entry
  logic listed;
  logic [CROSSING_W-1:0] owner;
  logic held;
  logic [HOLD_TAG_W-1:0] tag;
  logic splice_of_owner;

  assign tracked_append = append_valid[tracked_bank] && append_entry[tracked_bank] == tracked_entry;
  assign tracked_pop = pop_grant[tracked_bank] && pop_entry[tracked_bank] == tracked_entry;
  assign splice_of_owner = listed &&
      (splice_returned ? held && tag == return_tag : !held && owner == splice_crossing);
  assign tracked_splice = splice_grant[tracked_bank] && splice_of_owner;
  assign tracked_end_spliced = splice_grant[tracked_bank] &&
      (splice_list[tracked_bank].head == tracked_entry ||
       splice_list[tracked_bank].tail == tracked_entry);
  assign tracked_read = read_valid[tracked_bank] && read_entry[tracked_bank] == tracked_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      listed <= 1'b0;
      held   <= 1'b0;
    end else if (tracked_append) begin
      listed <= 1'b1;
      held   <= 1'b0;
      owner  <= append_record[tracked_bank].stamp;
    end else if (tracked_splice) begin
      listed <= 1'b0;
    end else if (hold_taken && listed && !held && owner == expiry_ptr) begin
      held <= 1'b1;
      tag  <= hold_tag_next;
    end
  end

  // walk of the owner crossing
  logic walk_expected;
  logic walk_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_expected <= 1'b0;
      walk_seen <= 1'b0;
    end else if (walk_start) begin
      walk_expected <= listed && owner == walk_start_crossing;
      walk_seen <= 1'b0;
    end else if (tracked_read) begin
      walk_seen <= 1'b1;
    end
  end

  // entry invariant
  always_comb begin
    if (initialized && rst_n) begin
      assert (!tracked_pop || !listed);
      assert (!tracked_append || !listed);
      assert (!append_valid[tracked_bank] || prefetch_count[tracked_bank] != '0);
      assert (!tracked_read || (listed && owner == walk_crossing));
      assert (!tracked_read || !walk_seen);
      assert (!walk_end || !walk_expected || walk_seen);
      assert (!tracked_end_spliced || splice_of_owner);
      assert (!held_return || return_tag_next != hold_tag_next);
    end
  end

  // a full write-to-release cycle of the followed entry
  logic was_read;

  always_ff @(posedge clk) begin
    if (!rst_n || tracked_append) begin
      was_read <= 1'b0;
    end else if (tracked_read) begin
      was_read <= 1'b1;
    end
  end

  always_comb begin
    if (initialized && rst_n) begin
      cover (tracked_splice && was_read && held == HOLD);
    end
  end

  // the same cycle with a link write-back of the followed entry while it is listed
  if (SCRUB) begin : g_scrub_cover
    logic writeback_seen;
    logic tracked_writeback;

    assign tracked_writeback = listed && writeback_grant[tracked_bank] &&
        writeback_entry[tracked_bank] == tracked_entry;

    always_ff @(posedge clk) begin
      if (!rst_n || tracked_append) begin
        writeback_seen <= 1'b0;
      end else if (tracked_writeback) begin
        writeback_seen <= 1'b1;
      end
    end

    always_comb begin
      if (initialized && rst_n) begin
        cover (tracked_splice && was_read && writeback_seen);
      end
    end
  end

  // With DIRECTED, records come in every cycle that allows one, a run is made for every closed
  // crossing, and the first entry of bank 0 is followed. The cover then shows the cycle at which
  // the first record is released after its read. Without HOLD no crossing is held, and with it
  // the cover asks for the record to be returned after a hold.
  if (DIRECTED) begin : g_directed
    always_comb begin
      assume (record_valid == (phase == '0 || phase == PHASE_W'(PHASES - 1)));
      assume (record_column == '0);
      assume (create_valid ==
              (phase == PHASE_W'(1) && run_head - copy_run < RUN_POINTER_W'(RUN_SLOTS)));
      assume (create_crossing == trigger_ptr);
      assume (tracked_bank == '0);
      assume (tracked_entry == '0);
      assume (HOLD || !deadline_choice);
    end
  end

endmodule
