module khb_entry_ghost_checkers
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_check
    khb_entry_ghost_checker u_ghost_checker (
        .clk(clk),
        .rst_n(rst_n),
        .sweeping(g_bank[bank].u_bank.sweeping),
        .quarantined(g_bank[bank].u_bank.quarantined),
        .free_count(g_bank[bank].u_bank.free_count),
        .free_tail(g_bank[bank].u_bank.free_tail),
        .prefetch_fill(g_bank[bank].u_bank.prefetch_fill),
        .prefetch_entry(g_bank[bank].u_bank.prefetch_entries[0]),
        .append_valid(g_bank[bank].u_bank.append_valid),
        .append_stamp(g_bank[bank].u_bank.append_record.stamp),
        .append_next(g_bank[bank].u_bank.append_link.next),
        .append_grant(g_bank[bank].u_bank.append_grant),
        .append_entry(g_bank[bank].u_bank.append_entries[0]),
        .append_written_next(g_bank[bank].u_bank.append_links[0].next),
        .pop_grant(g_bank[bank].u_bank.pop_grant),
        .pop_entry(g_bank[bank].u_bank.pop_entry),
        .read_grant(g_bank[bank].u_bank.read_grant),
        .read_entry(g_bank[bank].u_bank.read_entry),
        .response_valid(g_bank[bank].u_bank.data2_read),
        .response_next(g_bank[bank].u_bank.link2_link.next),
        .response_link_error(g_bank[bank].u_bank.link2_uncorrectable),
        .splice_grant(g_bank[bank].u_bank.splice_grant),
        .splice_link_write(g_bank[bank].u_bank.splice_link_write),
        .splice_list(g_bank[bank].u_bank.splice_list),
        .writeback_grant(g_bank[bank].u_bank.writeback_link_grant),
        .writeback_entry(g_bank[bank].u_bank.writeback_link_entry),
        .writeback_next(g_bank[bank].u_bank.writeback_link_value.next),
        .hold_taken(gate_bus.hold_taken),
        .hold_crossing(gate_bus.release_crossing)
    );
  end

endmodule

bind khb_top khb_entry_ghost_checkers u_entry_ghost_checkers (
    .clk  (clk),
    .rst_n(rst_n)
);
