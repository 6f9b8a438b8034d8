module khb_bank_ghost_harness
  import khb_pkg::*;
#(
    parameter int LISTS = 4,
    parameter bit COVERS = 1'b0,
    parameter bit DIRECTED = 1'b0,
    // role of each group of facts: 0 left out, 1 assumed, 2 asserted
    parameter int SHAPE_ROLE = 2,
    parameter int HELD_WORD_ROLE = 2,
    parameter int GHOST_ROLE = 2,
    localparam int LIST_ID_W = $clog2(LISTS),
    localparam int RANK_W = ENTRY_W + 1,
    localparam int LINK_CODE_W = LINK_W + secded_check_width(LINK_W),
    localparam int DEPTH = BANK_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // admission and index side, every choice free
    input logic append_request,
    input logic [LIST_ID_W-1:0] append_choice,
    input logic [COLUMN_W-1:0] append_column,
    input record_t append_data,
    input logic splice_request,
    input logic [LIST_ID_W-1:0] splice_choice,

    // reader and walkers
    input logic read_request,
    input logic [ENTRY_W-1:0] read_choice,
    input logic read_follow,
    input logic scrub_data_request,
    input logic [ENTRY_W-1:0] scrub_data_choice,
    input logic scrub_link_request,
    input logic [ENTRY_W-1:0] scrub_link_choice
);

  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] HELD = 2'd1;
  localparam logic [1:0] QUEUED = 2'd2;
  localparam logic [1:0] LISTED = 2'd3;

  khb_bank_if bank_bus ();

  khb_bank u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .bank_bus(bank_bus),
      .data_corrected(),
      .data_uncorrectable(),
      .link_corrected(),
      .link_uncorrectable(),
      .state_corrected(),
      .state_uncorrectable()
  );

  // crossing lists as the index keeps them
  logic [LISTS-1:0][ENTRY_W-1:0] list_head;
  logic [LISTS-1:0][ENTRY_W-1:0] list_tail;
  logic [LISTS-1:0][RANK_W-1:0] list_count;

  // ghost owner of every entry
  logic [DEPTH-1:0][1:0] owner;
  logic [DEPTH-1:0][LIST_ID_W-1:0] owner_list;
  logic [DEPTH-1:0][RANK_W-1:0] rank;
  logic [RANK_W-1:0] free_base;
  logic [RANK_W-1:0] ghost_free;
  logic [RANK_W-1:0] ghost_held;
  logic [RANK_W-1:0] ghost_queued;
  logic [LISTS-1:0][RANK_W-1:0] ghost_listed;

  // bank internals
  logic in_service;
  logic sweeping;
  logic [1:0] prefetch_fill;
  logic [1:0][ENTRY_W-1:0] prefetch_entries;
  logic [1:0] append_queued;
  logic [1:0] append_waited;
  logic [1:0][ENTRY_W-1:0] append_entries;
  link_t [1:0] append_links;
  logic append_grant;
  logic pop_grant;
  logic [ENTRY_W-1:0] pop_entry;
  logic splice_grant;
  logic read_grant;
  logic head_pending;
  logic link1_read;
  logic link1_pop;
  logic link1_scrub;
  logic [ENTRY_W-1:0] link1_entry;
  logic link2_pop;
  logic [ENTRY_W-1:0] link2_entry;
  link_t link2_link;
  logic [ENTRY_W-1:0] free_head;
  logic [ENTRY_W-1:0] free_tail;
  logic [RANK_W-1:0] free_count;
  logic [DEPTH-1:0][LINK_CODE_W-1:0] link_memory;
  logic [LINK_CODE_W-1:0] link_read_codeword;
  link_t link_decoded;
  logic writeback_grant;
  logic [ENTRY_W-1:0] writeback_entry;
  logic scrub1_valid;
  logic [ENTRY_W-1:0] scrub1_entry;
  logic scrub2_valid;
  logic [ENTRY_W-1:0] scrub2_entry;
  logic scrub2_written;
  logic [1:0] scrub_queued;
  logic [1:0][ENTRY_W-1:0] scrub_queue_entry;
  logic [1:0] scrub_queue_written;
  logic [1:0][LINK_W-1:0] scrub_queue_data;

  assign in_service = bank_bus.in_service;
  assign sweeping = u_bank.sweeping;
  assign prefetch_fill = u_bank.prefetch_fill;
  assign prefetch_entries = u_bank.prefetch_entries;
  assign append_queued = u_bank.append_queued;
  assign append_waited = u_bank.append_waited;
  assign append_entries = u_bank.append_entries;
  assign append_links = u_bank.append_links;
  assign append_grant = u_bank.append_grant;
  assign pop_grant = u_bank.pop_grant;
  assign pop_entry = u_bank.pop_entry;
  assign splice_grant = u_bank.splice_grant;
  assign read_grant = u_bank.read_grant;
  assign head_pending = u_bank.head_pending;
  assign link1_read = u_bank.link1_read;
  assign link1_pop = u_bank.link1_pop;
  assign link1_scrub = u_bank.link1_scrub;
  assign link1_entry = u_bank.link1_entry;
  assign link2_pop = u_bank.link2_pop;
  assign link2_entry = u_bank.link2_entry;
  assign link2_link = u_bank.link2_link;
  assign free_head = u_bank.free_head;
  assign free_tail = u_bank.free_tail;
  assign free_count = u_bank.free_count;
  assign link_read_codeword = u_bank.link_read_codeword;
  assign link_decoded = u_bank.link_decoded;
  assign writeback_grant = u_bank.writeback_link_grant;
  assign writeback_entry = u_bank.writeback_link_entry;
  assign scrub1_valid = u_bank.u_link_scrub.scrub1_valid;
  assign scrub1_entry = u_bank.u_link_scrub.scrub1_entry;
  assign scrub2_valid = u_bank.u_link_scrub.scrub2_valid;
  assign scrub2_entry = u_bank.u_link_scrub.scrub2_entry;
  assign scrub2_written = u_bank.u_link_scrub.scrub2_written;
  assign scrub_queued = u_bank.u_link_scrub.scrub_queued;
  assign scrub_queue_entry = u_bank.u_link_scrub.scrub_queue_entry;
  assign scrub_queue_written = u_bank.u_link_scrub.scrub_queue_written;
  assign scrub_queue_data = u_bank.u_link_scrub.scrub_queue_data;

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_memory
    assign link_memory[entry] = u_bank.u_link_ram.memory[entry];
  end

  // link words as stored
  link_t [DEPTH-1:0] stored_link;
  logic [DEPTH-1:0] stored_valid;
  logic read_codeword_valid;

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_code
    logic [LINK_CODE_W-1:0] expected_codeword;

    assign stored_link[entry] = link_memory[entry][LINK_W-1:0];

    khb_secded_encode #(
        .DATA_W(LINK_W)
    ) u_encode (
        .data(link_memory[entry][LINK_W-1:0]),
        .codeword(expected_codeword)
    );

    assign stored_valid[entry] = expected_codeword == link_memory[entry];
  end

  logic [LINK_CODE_W-1:0] read_expected_codeword;

  khb_secded_encode #(
      .DATA_W(LINK_W)
  ) u_read_encode (
      .data(link_read_codeword[LINK_W-1:0]),
      .codeword(read_expected_codeword)
  );

  assign read_codeword_valid = read_expected_codeword == link_read_codeword;

  // requests of the index side
  logic append_valid;
  logic [ENTRY_W-1:0] append_entry;
  logic splice_valid;
  logic splice_accept;
  logic [LISTS-1:0] appended_recently;
  logic [2:0] append_history_valid;
  logic [2:0][LIST_ID_W-1:0] append_history_list;
  logic [2:0][ENTRY_W-1:0] append_history_entry;

  assign append_valid = rst_n && append_request && bank_bus.prefetch_count != '0 &&
      !(splice_request && splice_choice == append_choice);
  assign append_entry = bank_bus.prefetch_entry;

  always_comb begin
    appended_recently = '0;
    appended_recently[append_choice] = append_valid;
    for (int age = 0; age < 2; age++) begin
      if (append_history_valid[age]) begin
        appended_recently[append_history_list[age]] = 1'b1;
      end
    end
  end

  // A list is spliced only three cycles after its last append, as the expiry pointer trails the
  // write pointer by the latency.
  assign splice_valid = rst_n && !sweeping && splice_request && !appended_recently[splice_choice];
  assign splice_accept = splice_valid && bank_bus.splice_ready;

  assign bank_bus.append_valid = append_valid;
  assign bank_bus.append_record = append_data;
  assign bank_bus.append_link = '{next: list_head[append_choice], column: append_column};
  assign bank_bus.splice_valid = splice_valid;
  assign bank_bus.splice_list = '{
          head: list_head[splice_choice],
          tail: list_tail[splice_choice],
          count: LIST_COUNT_W'(list_count[splice_choice])
      };
  assign bank_bus.admission_quarantine = 1'b0;
  assign bank_bus.release_quarantine = 1'b0;
  assign bank_bus.reader_quarantine = 1'b0;
  assign bank_bus.scrub_quarantine = 1'b0;
  assign bank_bus.scrub_rebuild = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      append_history_valid <= '0;
    end else begin
      append_history_valid <= {append_history_valid[1:0], append_valid};
    end
    append_history_list  <= {append_history_list[1:0], append_choice};
    append_history_entry <= {append_history_entry[1:0], append_entry};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_count <= '0;
    end else begin
      if (splice_accept) begin
        list_count[splice_choice] <= '0;
      end
      if (append_valid) begin
        list_head[append_choice]  <= append_entry;
        list_count[append_choice] <= list_count[append_choice] + 1'b1;
        if (list_count[append_choice] == '0) begin
          list_tail[append_choice] <= append_entry;
        end
      end
    end
  end

  // reads of any entry, or of the entry named by the latest response
  logic [ENTRY_W-1:0] read_entry;
  logic [ENTRY_W-1:0] followed_entry;

  assign read_entry = read_follow ? followed_entry : read_choice;

  always_ff @(posedge clk) begin
    if (bank_bus.response_valid) begin
      followed_entry <= bank_bus.response_link.next;
    end
  end

  assign bank_bus.read_valid = rst_n && !sweeping && read_request;
  assign bank_bus.read_entry = read_entry;
  assign bank_bus.scrub_data_valid = rst_n && scrub_data_request;
  assign bank_bus.scrub_data_entry = scrub_data_choice;
  assign bank_bus.scrub_link_valid = rst_n && scrub_link_request;
  assign bank_bus.scrub_link_entry = scrub_link_choice;

  // ghost update
  logic [RANK_W-1:0] splice_rank_base;

  assign splice_rank_base = free_base + free_count + list_count[splice_choice] - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_base <= '0;
      for (int entry = 0; entry < DEPTH; entry++) begin
        owner[entry] <= FREE;
        owner_list[entry] <= '0;
        rank[entry] <= RANK_W'(entry);
      end
    end else begin
      if (pop_grant) begin
        owner[pop_entry] <= HELD;
        free_base <= free_base + 1'b1;
      end
      if (append_valid) begin
        owner[append_entry] <= QUEUED;
        owner_list[append_entry] <= append_choice;
        rank[append_entry] <= list_count[append_choice];
      end
      if (append_grant) begin
        owner[append_entries[0]] <= LISTED;
      end
      if (splice_grant) begin
        for (int entry = 0; entry < DEPTH; entry++) begin
          if (owner[entry][1] && owner_list[entry] == splice_choice) begin
            owner[entry] <= FREE;
            rank[entry]  <= splice_rank_base - rank[entry];
          end
        end
      end
    end
  end

  // ghost counts
  always_comb begin
    ghost_free   = '0;
    ghost_held   = '0;
    ghost_queued = '0;
    ghost_listed = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      ghost_free   = ghost_free + RANK_W'(owner[entry] == FREE);
      ghost_held   = ghost_held + RANK_W'(owner[entry] == HELD);
      ghost_queued = ghost_queued + RANK_W'(owner[entry] == QUEUED);
      for (int list = 0; list < LISTS; list++) begin
        ghost_listed[list] = ghost_listed[list] +
            RANK_W'(owner[entry][1] && owner_list[entry] == LIST_ID_W'(list));
      end
    end
  end

  // successor of a listed entry, found in the ghost
  function automatic logic [ENTRY_W:0] ghost_successor(input logic [ENTRY_W-1:0] entry);
    logic [ENTRY_W:0] found;
    found = '0;
    for (int other = 0; other < DEPTH; other++) begin
      if (owner[other] == LISTED && owner_list[other] == owner_list[entry] &&
          rank[other] + 1'b1 == rank[entry]) begin
        found = {1'b1, ENTRY_W'(other)};
      end
    end
    return found;
  endfunction

  // read expectations
  logic read_check;
  logic [ENTRY_W:0] read_successor;
  logic read1_check;
  logic [ENTRY_W-1:0] read1_successor;
  logic read2_check;
  logic [ENTRY_W-1:0] read2_successor;

  assign read_check = read_grant && owner[read_entry] == LISTED && rank[read_entry] != '0;
  assign read_successor = ghost_successor(read_entry);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read1_check <= 1'b0;
      read2_check <= 1'b0;
    end else begin
      read1_check <= read_check;
      read2_check <= read1_check;
    end
    read1_successor <= read_successor[ENTRY_W-1:0];
    read2_successor <= read1_successor;
  end

  // checks
  // The facts fall into three groups, so that a task can assume a group proved by another
  // task and keep each induction step small: the pipeline shape and stored codewords, the
  // words held by the scrub pipeline, and the ghost.
  logic checking;

  assign checking = rst_n && !sweeping;

  // entries counted by the registers that hold them
  logic [7:0] counted_entries;

  always_comb begin
    counted_entries = 8'(free_count) + 8'(prefetch_fill);
    for (int list = 0; list < LISTS; list++) begin
      counted_entries = counted_entries + 8'(list_count[list]);
    end
  end

  // pipeline shape and stored codewords
  localparam int SHAPE_FACTS = 27;
  logic [SHAPE_FACTS-1:0] shape_facts;
  logic [DEPTH-1:0] stored_facts;
  logic [DEPTH-1:0] sweep_facts;

  assign shape_facts = {
    !rst_n || !u_bank.state_error_found,
    !rst_n || head_pending == (link1_pop || link2_pop),
    !rst_n || !u_bank.link2_uncorrectable,
    !rst_n || !(link1_read || link1_pop || link1_scrub) || read_codeword_valid,
    !rst_n || prefetch_fill <= 2'd2,
    !rst_n || append_queued[0] || !append_queued[1],
    !rst_n || (append_waited & ~append_queued) == '0,
    !rst_n || !append_waited[1],
    !rst_n || !read1_check || link1_read,
    !rst_n || scrub1_valid == link1_scrub,
    !rst_n || scrub_queued[0] || !scrub_queued[1],
    !rst_n || !(link1_pop && link2_pop),
    !rst_n || (!(link1_read && link1_scrub) && !(link1_pop && link1_scrub) &&
               !(link1_read && link1_pop)),
    !rst_n || u_bank.data1_read == link1_read,
    !rst_n || !read2_check || bank_bus.response_valid,
    !checking || counted_entries == 8'(DEPTH),
    !checking || in_service,
    !checking || !append_queued[0] || append_waited[0] ||
        (append_history_valid[0] && append_history_entry[0] == append_entries[0]),
    !checking || !append_queued[1] || append_waited[1] ||
        (append_history_valid[0] && append_history_entry[0] == append_entries[1]),
    !checking || !append_waited[0] ||
        (append_history_valid[1] && append_history_entry[1] == append_entries[0]),
    !checking || !append_queued[1] || append_waited[0],
    !(rst_n && sweeping) || (prefetch_fill == '0 && append_queued == '0 &&
                             append_waited == '0 && append_history_valid == '0),
    !(rst_n && sweeping) || (!read1_check && !read2_check && !link1_read),
    !(rst_n && sweeping) || (!head_pending && !link1_pop && !link2_pop),
    !(rst_n && sweeping) || (!scrub1_valid && !scrub2_valid && scrub_queued == '0),
    !(rst_n && sweeping) || (free_base == '0 && list_count == '0),
    !(rst_n && sweeping) || int'(u_bank.sweep_entry) < DEPTH
  };

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_stored_fact
    assign stored_facts[entry] = !rst_n || stored_valid[entry] ||
        (sweeping && ENTRY_W'(entry) >= u_bank.sweep_entry);
    assign sweep_facts[entry] = !(rst_n && sweeping) ||
        (owner[entry] == FREE && rank[entry] == RANK_W'(entry) &&
         (ENTRY_W'(entry) >= u_bank.sweep_entry ||
          stored_link[entry].next == ENTRY_W'(entry + 1)));
  end

  // words held by the scrub pipeline and the pops in flight
  localparam int HELD_WORD_FACTS = 5;
  logic [HELD_WORD_FACTS-1:0] held_word_facts;

  assign held_word_facts = {
    !rst_n || !link1_pop || link_read_codeword == link_memory[link1_entry],
    !rst_n || !scrub1_valid || link_read_codeword == link_memory[scrub1_entry],
    !rst_n || !scrub2_valid || scrub2_written || link2_link == stored_link[scrub2_entry],
    !rst_n || !scrub_queued[0] || scrub_queue_written[0] ||
        scrub_queue_data[0] == stored_link[scrub_queue_entry[0]],
    !rst_n || !scrub_queued[1] || scrub_queue_written[1] ||
        scrub_queue_data[1] == stored_link[scrub_queue_entry[1]]
  };

  // ghost
  localparam int GHOST_FACTS = 35;
  logic [GHOST_FACTS-1:0] ghost_facts;
  logic [LISTS-1:0] list_head_facts;
  logic [LISTS-1:0] list_tail_facts;
  logic [DEPTH-1:0][6:0] entry_facts;
  logic [DEPTH-1:0][DEPTH-1:0] distinct_facts;

  assign ghost_facts = {
    !checking || !pop_grant || (owner[pop_entry] == FREE && rank[pop_entry] == free_base),
    !checking || !append_valid || owner[append_entry] == HELD,
    !checking || !append_grant || owner[append_entries[0]] == QUEUED,
    !checking || !read_check || read_successor[ENTRY_W],
    !checking || !read2_check || bank_bus.response_link.next == read2_successor,
    !checking || !read2_check || !bank_bus.response_link_error,
    !checking || !read1_check || link_decoded.next == read1_successor,
    !checking || !append_history_valid[2] || owner[append_history_entry[2]] == LISTED,
    !checking || !append_history_valid[1] || owner[append_history_entry[1]][1],
    !checking || !append_history_valid[0] || owner[append_history_entry[0]] == QUEUED,
    !checking || !append_history_valid[0] ||
        owner_list[append_history_entry[0]] == append_history_list[0],
    !checking || !append_history_valid[1] ||
        owner_list[append_history_entry[1]] == append_history_list[1],
    !checking || !append_history_valid[2] ||
        owner_list[append_history_entry[2]] == append_history_list[2],
    !checking || free_count == '0 ||
        (owner[free_tail] == FREE && rank[free_tail] == free_base + free_count - 1'b1),
    !checking || head_pending || free_count == '0 ||
        (owner[free_head] == FREE && rank[free_head] == free_base),
    !checking || !link1_pop || (owner[link1_entry] == HELD && rank[link1_entry] + 1'b1 == free_base),
    !checking || !link1_pop || free_count == '0 ||
        (owner[link_decoded.next] == FREE && rank[link_decoded.next] == free_base),
    !checking || !link2_pop || owner[link2_entry] != FREE,
    !checking || !link2_pop || free_count == '0 ||
        (owner[link2_link.next] == FREE && rank[link2_link.next] == free_base),
    !checking || prefetch_fill == '0 || owner[prefetch_entries[0]] == HELD,
    !checking || prefetch_fill < 2'd2 ||
        (owner[prefetch_entries[1]] == HELD && prefetch_entries[1] != prefetch_entries[0]),
    !checking || !append_queued[0] || owner[append_entries[0]] == QUEUED,
    !checking || !append_queued[1] ||
        (owner[append_entries[1]] == QUEUED && append_entries[1] != append_entries[0]),
    !checking || !append_queued[0] || rank[append_entries[0]] == '0 ||
        (owner[append_links[0].next] == LISTED &&
         owner_list[append_links[0].next] == owner_list[append_entries[0]] &&
         rank[append_links[0].next] + 1'b1 == rank[append_entries[0]]),
    !checking || !append_queued[1] || rank[append_entries[1]] == '0 ||
        (owner[append_links[1].next][1] &&
         owner_list[append_links[1].next] == owner_list[append_entries[1]] &&
         rank[append_links[1].next] + 1'b1 == rank[append_entries[1]]),
    !checking || &list_head_facts,
    !checking || &list_tail_facts,
    !checking || !(append_history_valid[0] && append_history_valid[1] &&
                   append_history_entry[0] == append_history_entry[1]),
    !checking || !(append_history_valid[0] && append_history_valid[2] &&
                   append_history_entry[0] == append_history_entry[2]),
    !checking || !(append_history_valid[1] && append_history_valid[2] &&
                   append_history_entry[1] == append_history_entry[2]),
    !checking || !splice_grant || list_count[splice_choice] != '0,
    !checking || free_count == ghost_free,
    !checking || ghost_held == RANK_W'(prefetch_fill),
    !checking || ghost_queued == RANK_W'(append_queued[0]) + RANK_W'(append_queued[1]),
    !checking || ghost_listed == list_count
  };

  for (genvar list = 0; list < LISTS; list++) begin : g_list_fact
    assign list_head_facts[list] = list_count[list] == '0 ||
        (owner[list_head[list]][1] && owner_list[list_head[list]] == LIST_ID_W'(list) &&
         rank[list_head[list]] + 1'b1 == list_count[list]);
    assign list_tail_facts[list] = list_count[list] == '0 ||
        (owner[list_tail[list]][1] && owner_list[list_tail[list]] == LIST_ID_W'(list) &&
         rank[list_tail[list]] == '0);
  end

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry_fact
    assign entry_facts[entry] = {
      !checking || !splice_grant || owner[entry] != QUEUED || owner_list[entry] != splice_choice,
      !checking || owner[entry] != HELD ||
          (prefetch_fill != '0 && prefetch_entries[0] == ENTRY_W'(entry)) ||
          (prefetch_fill == 2'd2 && prefetch_entries[1] == ENTRY_W'(entry)),
      !checking || owner[entry] != QUEUED ||
          (append_queued[0] && append_entries[0] == ENTRY_W'(entry)) ||
          (append_queued[1] && append_entries[1] == ENTRY_W'(entry)),
      !checking || !owner[entry][1] || rank[entry] < list_count[owner_list[entry]],
      !checking || owner[entry] != FREE || RANK_W'(rank[entry] - free_base) < free_count,
      !checking || owner[entry] != LISTED || rank[entry] == '0 ||
          (owner[stored_link[entry].next] == LISTED &&
           owner_list[stored_link[entry].next] == owner_list[entry] &&
           rank[stored_link[entry].next] + 1'b1 == rank[entry]),
      !checking || owner[entry] != FREE ||
          RANK_W'(rank[entry] - free_base + 1'b1) == free_count ||
          (owner[stored_link[entry].next] == FREE &&
           rank[stored_link[entry].next] == rank[entry] + 1'b1)
    };

    for (genvar other = 0; other < DEPTH; other++) begin : g_other
      if (other > entry) begin : g_pair
        assign distinct_facts[entry][other] = !checking ||
            (!(owner[entry][1] && owner[other][1] && owner_list[entry] == owner_list[other] &&
               rank[entry] == rank[other]) &&
             !(owner[entry] == FREE && owner[other] == FREE && rank[entry] == rank[other]));
      end else begin : g_same
        assign distinct_facts[entry][other] = 1'b1;
      end
    end
  end

  khb_formal_facts #(
      .WIDTH(SHAPE_FACTS + 2 * DEPTH),
      .ROLE (SHAPE_ROLE)
  ) u_shape_facts (
      .facts({shape_facts, stored_facts, sweep_facts})
  );

  khb_formal_facts #(
      .WIDTH(HELD_WORD_FACTS),
      .ROLE (HELD_WORD_ROLE)
  ) u_held_word_facts (
      .facts(held_word_facts)
  );

  khb_formal_facts #(
      .WIDTH(GHOST_FACTS + 7 * DEPTH + DEPTH * DEPTH),
      .ROLE (GHOST_ROLE)
  ) u_ghost_facts (
      .facts({ghost_facts, entry_facts, distinct_facts})
  );

  // covers, in one bank only to keep the cover run short
  if (COVERS) begin : g_cover
    logic [DEPTH-1:0] spliced_before;
    logic [1:0] walk_depth;
    logic [LIST_ID_W-1:0] walk_list;
    logic walk_head;
    logic walk_next;

    assign walk_head = read_grant && !read_follow && owner[read_entry] == LISTED &&
        rank[read_entry] + 1'b1 == list_count[owner_list[read_entry]] &&
        list_count[owner_list[read_entry]] >= RANK_W'(3);
    assign walk_next = read_grant && read_follow && walk_depth != '0 &&
        owner[read_entry] == LISTED && owner_list[read_entry] == walk_list &&
        rank[read_entry] + RANK_W'(walk_depth) + 1'b1 == list_count[walk_list];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        spliced_before <= '0;
        walk_depth <= '0;
      end else begin
        if (splice_grant) begin
          for (int entry = 0; entry < DEPTH; entry++) begin
            if (owner[entry][1] && owner_list[entry] == splice_choice) begin
              spliced_before[entry] <= 1'b1;
            end
          end
        end
        if (walk_head) begin
          walk_depth <= 2'd1;
          walk_list  <= owner_list[read_entry];
        end else if (walk_next && walk_depth != 2'd3) begin
          walk_depth <= walk_depth + 1'b1;
        end else if (splice_accept && splice_choice == walk_list) begin
          walk_depth <= '0;
        end
      end
    end

    always_comb begin
      if (checking && !DIRECTED) begin
        cover (list_count[0] >= RANK_W'(3) && ghost_queued == '0);
        cover (walk_depth == 2'd3);
        cover (splice_grant && splice_choice == walk_list && walk_depth == 2'd3);
        cover (writeback_grant && owner[writeback_entry] == LISTED);
      end
      if (checking && DIRECTED) begin
        cover (append_valid && spliced_before[append_entry]);
      end
    end
  end

  // With DIRECTED, list 0 takes three entries and is spliced, and every other record goes to
  // list 1, so the free list runs down to the spliced entries in the fewest cycles.
  if (DIRECTED) begin : g_directed
    always_comb begin
      assume (append_request);
      assume (append_choice == ((list_count[0] < RANK_W'(3)) ? '0 : LIST_ID_W'(1)));
      assume (splice_request == (list_count[0] >= RANK_W'(3)));
      assume (splice_choice == '0);
      assume (!read_request && !scrub_data_request && !scrub_link_request);
    end
  end

endmodule
