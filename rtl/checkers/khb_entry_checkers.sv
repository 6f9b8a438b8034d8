// The unit testbench of the bank splices and reads lists that no append built, so the check
// is bound to the top level, where every list comes from admission.
module khb_entry_checkers
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_check
    khb_entry_checker u_entry_checker (
        .clk(clk),
        .rst_n(rst_n),
        .sweeping(g_bank[bank].u_bank.sweeping),
        .append_valid(g_bank[bank].u_bank.append_valid),
        .prefetch_fill(g_bank[bank].u_bank.prefetch_fill),
        .prefetch_entry(g_bank[bank].u_bank.prefetch_entries[0]),
        .append_stamp(g_bank[bank].u_bank.append_record.stamp),
        .append_grant(g_bank[bank].u_bank.append_grant),
        .append_entry(g_bank[bank].u_bank.append_entries[0]),
        .append_next(g_bank[bank].u_bank.append_links[0].next),
        .pop_grant(g_bank[bank].u_bank.pop_grant),
        .pop_entry(g_bank[bank].u_bank.pop_entry),
        .read_grant(g_bank[bank].u_bank.read_grant),
        .read_entry(g_bank[bank].u_bank.read_entry),
        .read_crossing(u_matcher.u_reader.issue_crossing),
        .splice_grant(g_bank[bank].u_bank.splice_grant),
        .splice_list(g_bank[bank].u_bank.splice_list),
        .quarantined(g_bank[bank].u_bank.quarantined),
        .response_link_error(g_bank[bank].u_bank.link2_uncorrectable),
        .release_clear(audit_bus.release_clear),
        .release_slot(audit_bus.release_slot),
        .hold_taken(gate_bus.hold_taken),
        .hold_crossing(gate_bus.release_crossing),
        .held_valid(gate_bus.held_valid),
        .held_ready(gate_bus.held_ready),
        .held_list(gate_bus.held_list[bank]),
        .held_list_bad(gate_bus.held_list_bad[bank]),
        .walk_start(u_matcher.u_reader.slot_load),
        .walk_start_crossing(u_matcher.u_reader.slot_crossing),
        .walk_start_list_bad(u_matcher.u_reader.slot_uncorrectable.list[bank]),
        .walk_end(u_matcher.u_reader.issue_retire)
    );
  end

endmodule

bind khb_top khb_entry_checkers u_entry_checkers (
    .clk  (clk),
    .rst_n(rst_n)
);
