module khb_trigger_queue
  import khb_pkg::*;
#(
    parameter bit TRIPLICATE = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // push from run creation
    input logic push,
    input logic [TAG_W-1:0] push_tag,
    input logic [CROSSING_W-1:0] push_crossing,
    input logic [WINDOW_W-1:0] push_window_less_one,
    input logic [RUN_INDEX_W-1:0] push_first_run,

    // head, registered, and pop from the event builder
    input logic pop,
    output logic head_valid,
    output logic [TAG_W-1:0] head_tag,
    output logic [CROSSING_W-1:0] head_crossing,
    output logic [WINDOW_W-1:0] head_window_less_one,
    output logic [RUN_INDEX_W-1:0] head_first_run,
    output logic head_uncorrectable,

    output logic [TRIGGER_INDEX_W:0] count,
    output logic [QUEUE_COUNT_W-1:0] corrected
);

  // tag and crossing, shown in the event words
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [CROSSING_W-1:0] crossing;
  } entry_t;

  // window and first run, which steer the run use counts
  typedef struct packed {
    logic [WINDOW_W-1:0] window_less_one;
    logic [RUN_INDEX_W-1:0] first_run;
  } binding_t;

  localparam int QUEUE_ENTRY_W = $bits(entry_t);
  localparam int BINDING_W = $bits(binding_t);

  entry_t push_entry;
  entry_t entry_value[TRIGGER_DEPTH];
  entry_t head_entry;
  binding_t push_binding;
  binding_t binding_value[TRIGGER_DEPTH];
  binding_t head_binding;
  logic [TRIGGER_DEPTH-1:0] entry_corrected;
  logic [TRIGGER_DEPTH-1:0] entry_uncorrectable;
  logic [TRIGGER_DEPTH-1:0] binding_disagree;
  logic [TRIGGER_INDEX_W-1:0] head_index;
  logic [TRIGGER_INDEX_W-1:0] tail_index;
  logic [TRIGGER_INDEX_W-1:0] next_head_index;
  logic pop_taken;

  assign push_entry   = '{tag: push_tag, crossing: push_crossing};
  assign push_binding = '{window_less_one: push_window_less_one, first_run: push_first_run};

  // The binding of a trigger to its runs is triplicated, not coded. A double error in a coded
  // word keeps its stored bits, and wrong run indices would leave use counts that never
  // return to zero, so that runs are never freed again.
  for (genvar index = 0; index < TRIGGER_DEPTH; index++) begin : g_entry
    logic load;
    logic [QUEUE_ENTRY_W-1:0] value;
    logic [BINDING_W-1:0] binding;

    assign load = push && tail_index == TRIGGER_INDEX_W'(index);

    khb_coded_reg #(
        .WIDTH(QUEUE_ENTRY_W)
    ) u_entry (
        .clk(clk),
        .rst_n(rst_n),
        .load(load),
        .next(push_entry),
        .value(value),
        .corrected(entry_corrected[index]),
        .uncorrectable(entry_uncorrectable[index])
    );

    khb_tmr_reg #(
        .WIDTH(BINDING_W),
        .TRIPLICATE(TRIPLICATE)
    ) u_binding (
        .clk(clk),
        .rst_n(rst_n),
        .next(load ? push_binding : binding_value[index]),
        .value(binding),
        .disagree(binding_disagree[index])
    );

    assign entry_value[index]   = entry_t'(value);
    assign binding_value[index] = binding_t'(binding);
  end

  // Every entry and binding found in a cycle counts on its own. The count is registered to keep
  // the 64-input popcount off the counter add, so it reaches the counter a cycle later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corrected <= '0;
    end else begin
      corrected <= QUEUE_COUNT_W'($countones({entry_corrected, binding_disagree}));
    end
  end

  // pointers
  assign pop_taken = pop && count != '0;
  assign next_head_index = pop_taken ? head_index + 1'b1 : head_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_index <= '0;
      tail_index <= '0;
      count <= '0;
    end else begin
      head_index <= next_head_index;
      if (push) begin
        tail_index <= tail_index + 1'b1;
      end
      if (push && !pop_taken) begin
        count <= count + 1'b1;
      end else if (pop_taken && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  // The head is registered to keep the decoders and the 32-way mux out of the builder's
  // paths. An entry pushed into an empty queue shows up two cycles after the push.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else begin
      head_valid <= pop_taken ? count > (TRIGGER_INDEX_W + 1)'(1) : count != '0;
    end
  end

  always_ff @(posedge clk) begin
    head_entry <= entry_value[next_head_index];
    head_binding <= binding_value[next_head_index];
    head_uncorrectable <= entry_uncorrectable[next_head_index];
  end

  assign head_tag = head_entry.tag;
  assign head_crossing = head_entry.crossing;
  assign head_window_less_one = head_binding.window_less_one;
  assign head_first_run = head_binding.first_run;

endmodule
