module khb_queue_upset_miter
  import khb_pkg::*;
#(
    localparam int COPIES = 3,
    localparam int COPY_W = $clog2(COPIES),
    localparam int BINDING_W = WINDOW_W + RUN_INDEX_W,
    localparam int COUNT_W = TRIGGER_INDEX_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic [TAG_W-1:0] push_tag,
    input logic [CROSSING_W-1:0] push_crossing,
    input logic [WINDOW_W-1:0] push_window_less_one,
    input logic [RUN_INDEX_W-1:0] push_first_run,
    input logic pop,

    // one deposit per cycle into one copy of one binding of the upset instance
    input logic deposit_valid,
    input logic [TRIGGER_INDEX_W-1:0] deposit_entry,
    input logic [COPY_W-1:0] deposit_copy,
    input logic [BINDING_W-1:0] deposit_value
);

  typedef struct packed {
    logic head_valid;
    logic [TAG_W-1:0] head_tag;
    logic [CROSSING_W-1:0] head_crossing;
    logic [WINDOW_W-1:0] head_window_less_one;
    logic [RUN_INDEX_W-1:0] head_first_run;
    logic head_uncorrectable;
    logic [COUNT_W-1:0] count;
  } queue_outputs_t;

  queue_outputs_t reference_outputs;
  queue_outputs_t upset_outputs;
  logic [QUEUE_COUNT_W-1:0] reference_corrected;
  logic [QUEUE_COUNT_W-1:0] upset_corrected;

  khb_trigger_queue #(
      .TRIPLICATE(1'b1)
  ) u_reference (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_tag(push_tag),
      .push_crossing(push_crossing),
      .push_window_less_one(push_window_less_one),
      .push_first_run(push_first_run),
      .pop(pop),
      .head_valid(reference_outputs.head_valid),
      .head_tag(reference_outputs.head_tag),
      .head_crossing(reference_outputs.head_crossing),
      .head_window_less_one(reference_outputs.head_window_less_one),
      .head_first_run(reference_outputs.head_first_run),
      .head_uncorrectable(reference_outputs.head_uncorrectable),
      .count(reference_outputs.count),
      .corrected(reference_corrected)
  );

  khb_trigger_queue #(
      .TRIPLICATE(1'b1)
  ) u_upset (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_tag(push_tag),
      .push_crossing(push_crossing),
      .push_window_less_one(push_window_less_one),
      .push_first_run(push_first_run),
      .pop(pop),
      .head_valid(upset_outputs.head_valid),
      .head_tag(upset_outputs.head_tag),
      .head_crossing(upset_outputs.head_crossing),
      .head_window_less_one(upset_outputs.head_window_less_one),
      .head_first_run(upset_outputs.head_first_run),
      .head_uncorrectable(upset_outputs.head_uncorrectable),
      .count(upset_outputs.count),
      .corrected(upset_corrected)
  );

  // reset in the first cycle
  logic initialized;

  initial initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  // matcher side of the queue, as in the order proof
  always_comb begin
    if (!initialized) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume (!push || reference_outputs.count < COUNT_W'(TRIGGER_DEPTH));
      assume (!pop || reference_outputs.head_valid);
    end
  end

  // copy inputs of the upset instance
  // The proof script connects the D input of each binding copy flip-flop of u_upset to these
  // nets. Without a deposit they reproduce the register exactly.
  (* keep *) logic [TRIGGER_DEPTH-1:0][COPIES-1:0][BINDING_W-1:0] binding_copy_d;

  logic [TRIGGER_DEPTH-1:0] entry_state_equal;
  logic [TRIGGER_DEPTH-1:0] single_wrong_copy;

  for (genvar entry = 0; entry < TRIGGER_DEPTH; entry++) begin : g_entry
    logic [COPIES-1:0] wrong;
    logic [BINDING_W-1:0] reference_binding;

    for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
      always_comb begin
        binding_copy_d[entry][copy] = rst_n ? u_upset.g_entry[entry].u_binding.next : '0;
        if (deposit_valid && deposit_entry == TRIGGER_INDEX_W'(entry) &&
            deposit_copy == COPY_W'(copy)) begin
          binding_copy_d[entry][copy] = deposit_value;
        end
      end
    end

    assign reference_binding = u_reference.g_entry[entry].u_binding.value;
    assign wrong = {
      u_upset.g_entry[entry].u_binding.copy[2] != reference_binding,
      u_upset.g_entry[entry].u_binding.copy[1] != reference_binding,
      u_upset.g_entry[entry].u_binding.copy[0] != reference_binding
    };
    assign single_wrong_copy[entry] = (wrong & (wrong - 1'b1)) == '0 &&
        !u_reference.g_entry[entry].u_binding.disagree;
    assign entry_state_equal[entry] =
        u_upset.g_entry[entry].u_entry.stored == u_reference.g_entry[entry].u_entry.stored;
  end

  // every output of the unit equal, with the state that makes it inductive
  // The head fields are not reset and mean nothing while head_valid is low, so they are
  // compared only with a valid head.
  logic outputs_equal;
  logic pointers_equal;

  assign outputs_equal = upset_outputs.head_valid == reference_outputs.head_valid &&
      upset_outputs.count == reference_outputs.count &&
      (!reference_outputs.head_valid || upset_outputs == reference_outputs);
  assign pointers_equal = u_upset.head_index == u_reference.head_index &&
      u_upset.tail_index == u_reference.tail_index &&
      (!reference_outputs.head_valid || (u_upset.head_entry == u_reference.head_entry &&
      u_upset.head_binding == u_reference.head_binding));

  always_comb begin
    if (initialized) begin
      assert (outputs_equal);
      assert (&single_wrong_copy);
      assert (&entry_state_equal);
      assert (pointers_equal);
    end
  end

  // the deposit lands
  always_comb begin
    if (initialized) begin
      cover (upset_corrected && !reference_corrected);
    end
  end

endmodule
