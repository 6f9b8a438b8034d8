module khb_scrub_rebuild
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic [CROSSING_W-1:0] write_ptr,
    input logic [CROSSING_W-1:0] expiry_ptr,
    input logic [RUN_INDEX_W:0] held_count,
    input logic held_return,
    input logic quarantined,
    input logic sweeping,
    output logic rebuild
);

  typedef enum logic [2:0] {
    REBUILD_IDLE,
    REBUILD_WAIT,
    REBUILD_HELD,
    REBUILD_START,
    REBUILD_SWEEP
  } rebuild_state_e;

  rebuild_state_e state;
  logic [CROSSING_W-1:0] last_open;
  logic released;
  logic [RUN_INDEX_W:0] held_left;
  logic [RUN_INDEX_W:0] held_left_now;
  logic [RUN_INDEX_W:0] held_at_release;

  // The noted crossing and all before it are released once it lies further from the expiry
  // pointer than the write pointer does.
  assign released = crossing_offset(last_open, expiry_ptr) > crossing_offset(write_ptr, expiry_ptr);

  // Crossings held when the noted one counts as released may still have lists in the bank. They
  // are returned in crossing order ahead of any later hold, so counting returns is enough.
  assign held_at_release = held_count - (RUN_INDEX_W + 1)'(held_return);
  assign held_left_now = held_left - (RUN_INDEX_W + 1)'(held_return);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= REBUILD_IDLE;
    end else begin
      unique case (state)
        REBUILD_IDLE: begin
          if (enable && quarantined && !sweeping) begin
            state <= REBUILD_WAIT;
          end
        end
        REBUILD_WAIT: begin
          if (released) begin
            state <= held_at_release == '0 ? REBUILD_START : REBUILD_HELD;
          end
        end
        REBUILD_HELD: begin
          if (held_left_now == '0) begin
            state <= REBUILD_START;
          end
        end
        REBUILD_START: begin
          state <= REBUILD_SWEEP;
        end
        REBUILD_SWEEP: begin
          if (!sweeping) begin
            state <= REBUILD_IDLE;
          end
        end
        default: begin
          state <= REBUILD_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == REBUILD_IDLE) begin
      last_open <= write_ptr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_left <= '0;
    end else if (state == REBUILD_WAIT) begin
      held_left <= held_at_release;
    end else if (state == REBUILD_HELD) begin
      held_left <= held_left_now;
    end
  end

  assign rebuild = state == REBUILD_START;

endmodule
