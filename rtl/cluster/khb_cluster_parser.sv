module khb_cluster_parser
  import khb_pkg::*;
  import khb_cluster_pkg::*;
#(
    parameter bit TRIPLICATE = 1'b1
) (
    input logic clk,
    input logic rst_n,

    khb_cluster_word_if.sink event_bus,
    khb_cluster_fill_if.parser fill_bus,
    khb_cluster_overflow_if.parser overflow_bus,
    khb_cluster_field_if.source bypass_bus,

    // mode
    input  logic compress_request,
    input  logic pipeline_idle,
    output logic compress_active,
    output logic mode_pending,

    // counter pulses
    output logic record_in,
    output logic overflow_record,
    output logic format_error,
    output logic parity_error,
    output logic vote_disagree
);

  localparam logic [FIELD_COUNT_W-1:0] CONTEXT_FULL = FIELD_COUNT_W'(CONTEXT_RECORDS);
  localparam int UNCORRECTABLE_BIT = WORD_W - WORD_TYPE_W - 1;

  typedef enum logic [2:0] {
    FRAME_IDLE           = 3'd0,
    FRAME_SUMMARY        = 3'd1,
    FRAME_RECORDS        = 3'd2,
    FRAME_OVERFLOW       = 3'd3,
    FRAME_CLOSE_FILL     = 3'd4,
    FRAME_CLOSE_OVERFLOW = 3'd5
  } frame_state_e;

  typedef struct packed {
    frame_state_e state;
    logic [FIELD_COUNT_W-1:0] announced;
    logic [FIELD_COUNT_W-1:0] taken;
    logic [CROSSING_W-1:0] crossing;
    logic [WINDOW_W-1:0] window_less_one;
  } frame_t;

  typedef enum logic [1:0] {
    TARGET_FILL     = 2'd0,
    TARGET_OVERFLOW = 2'd1,
    TARGET_BYPASS   = 2'd2
  } target_e;

  typedef struct packed {
    logic valid;
    target_e target;
    fill_op_e op;
    logic last;
    logic overflow;
    logic close;
  } request_t;

  frame_t frame;
  frame_t frame_next;
  request_t request;
  request_t request_next;
  logic mode;
  logic mode_next;
  logic frame_disagree;
  logic request_disagree;
  logic mode_disagree;

  // request data
  logic [WORD_W-1:0] request_word;
  logic [WORD_W-1:0] word_next;
  cluster_record_t request_record;
  cluster_record_t record_next;
  logic request_error;
  logic error_next;
  logic load;
  summary_word_t bypass_word;
  summary_word_t fill_word;

  // word on the bus
  word_type_e word_type;
  header_word_t header;
  summary_word_t summary;
  record_word_t record_word;
  logic [CROSSING_W-1:0] stamp_offset;
  logic [FIELD_COUNT_W-1:0] taken_after;
  logic count_done;
  logic context_done;
  logic open;
  frame_state_e cut_state;

  // actions of the cycle
  logic request_taken;
  logic slot_free;
  logic header_wait;
  logic record_wait;
  logic take;
  logic drop;
  logic cut;
  logic record_taken;
  logic overflow_taken;
  logic context_error;

  assign word_type = word_type_e'(event_bus.data[WORD_W-1-:WORD_TYPE_W]);
  assign header = header_word_t'(event_bus.data);
  assign summary = summary_word_t'(event_bus.data);
  assign record_word = record_word_t'(event_bus.data);

  // record position in the event
  assign stamp_offset = record_word.record.stamp - frame.crossing;
  assign taken_after = frame.taken + 1'b1;
  assign count_done = taken_after == frame.announced;
  assign context_done = taken_after == CONTEXT_FULL;
  assign open = frame.state inside {FRAME_SUMMARY, FRAME_RECORDS, FRAME_OVERFLOW};

  // A cut event in bypass mode simply ends, as nothing is added to its words.
  always_comb begin
    if (!mode) begin
      cut_state = FRAME_IDLE;
    end else if (frame.state == FRAME_OVERFLOW) begin
      cut_state = FRAME_CLOSE_OVERFLOW;
    end else begin
      cut_state = FRAME_CLOSE_FILL;
    end
  end

  always_comb begin
    record_next.error = event_bus.error;
    record_next.raw = record_word.uncorrectable || event_bus.error ||
        (stamp_offset > CROSSING_W'(frame.window_less_one));
    record_next.offset = OFFSET_W'(stamp_offset);
    record_next.uncorrectable = record_word.uncorrectable;
    record_next.column = record_word.column;
    record_next.record = record_word.record;
  end

  // output slot
  assign request_taken = (fill_bus.valid && fill_bus.ready) ||
      (overflow_bus.valid && overflow_bus.ready) || (bypass_bus.valid && bypass_bus.ready);
  assign slot_free = !request.valid || request_taken;

  // A header without a free context and an overflow record ahead of the emitter stay in the
  // receiver, so the link stalls rather than the request slot holding an extra word.
  assign header_wait = mode && !fill_bus.header_ready;
  assign record_wait = mode && frame.state == FRAME_OVERFLOW && !overflow_bus.ready;

  // framing
  always_comb begin
    frame_next = frame;
    request_next = request;
    mode_next = mode;
    word_next = event_bus.data;
    error_next = event_bus.error;
    load = 1'b0;
    take = 1'b0;
    drop = 1'b0;
    cut = 1'b0;
    record_taken = 1'b0;
    overflow_taken = 1'b0;

    if (request_taken) begin
      request_next.valid = 1'b0;
    end

    unique case (frame.state)
      FRAME_CLOSE_FILL: begin
        if (slot_free) begin
          load = 1'b1;
          error_next = 1'b1;
          request_next = '{
              valid: 1'b1,
              target: TARGET_FILL,
              op: FILL_CLOSE,
              last: 1'b1,
              overflow: 1'b0,
              close: 1'b0
          };
          frame_next.state = FRAME_IDLE;
        end
      end

      FRAME_CLOSE_OVERFLOW: begin
        if (slot_free) begin
          load = 1'b1;
          request_next = '{
              valid: 1'b1,
              target: TARGET_OVERFLOW,
              op: FILL_CLOSE,
              last: 1'b0,
              overflow: 1'b0,
              close: 1'b1
          };
          frame_next.state = FRAME_IDLE;
        end
      end

      default: begin
        // sender's ready fell
        if (event_bus.flush) begin
          if (open) begin
            frame_next.state = cut_state;
          end
        end else if (event_bus.valid) begin
          unique case (word_type)
            WORD_HEADER: begin
              // The header stays on the bus while the open event is closed, and is taken as a
              // new event afterwards.
              if (open) begin
                cut = 1'b1;
                frame_next.state = cut_state;
              end else if (mode_pending) begin
                if (pipeline_idle && !request.valid) begin
                  mode_next = compress_request;
                end
              end else if (slot_free && !header_wait) begin
                take = 1'b1;
                load = 1'b1;
                request_next = '{
                    valid: 1'b1,
                    target: mode ? TARGET_FILL : TARGET_BYPASS,
                    op: FILL_HEADER,
                    last: 1'b0,
                    overflow: 1'b0,
                    close: 1'b0
                };
                frame_next.state = FRAME_SUMMARY;
                frame_next.crossing = header.crossing;
                frame_next.window_less_one = header.window_less_one;
              end
            end

            WORD_SUMMARY: begin
              if (frame.state != FRAME_SUMMARY) begin
                take = 1'b1;
                drop = 1'b1;
              end else if (slot_free) begin
                take = 1'b1;
                load = 1'b1;
                request_next = '{
                    valid: 1'b1,
                    target: mode ? TARGET_FILL : TARGET_BYPASS,
                    op: FILL_SUMMARY,
                    last: summary.record_count == '0,
                    overflow: 1'b0,
                    close: 1'b0
                };
                frame_next.state = (summary.record_count == '0) ? FRAME_IDLE : FRAME_RECORDS;
                frame_next.announced = summary.record_count;
                frame_next.taken = '0;
              end
            end

            WORD_RECORD: begin
              if (!(frame.state inside {FRAME_RECORDS, FRAME_OVERFLOW})) begin
                take = 1'b1;
                drop = 1'b1;
              end else if (slot_free && !record_wait) begin
                take = 1'b1;
                load = 1'b1;
                record_taken = 1'b1;
                frame_next.taken = taken_after;
                if (!mode) begin
                  word_next[UNCORRECTABLE_BIT] = record_word.uncorrectable || event_bus.error;
                  request_next = '{
                      valid: 1'b1,
                      target: TARGET_BYPASS,
                      op: FILL_RECORD,
                      last: 1'b0,
                      overflow: 1'b0,
                      close: 1'b0
                  };
                  if (count_done) begin
                    frame_next.state = FRAME_IDLE;
                  end
                end else if (frame.state == FRAME_RECORDS) begin
                  request_next = '{
                      valid: 1'b1,
                      target: TARGET_FILL,
                      op: FILL_RECORD,
                      last: count_done || context_done,
                      overflow: context_done && !count_done,
                      close: 1'b0
                  };
                  if (count_done) begin
                    frame_next.state = FRAME_IDLE;
                  end else if (context_done) begin
                    frame_next.state = FRAME_OVERFLOW;
                  end
                end else begin
                  overflow_taken = 1'b1;
                  request_next = '{
                      valid: 1'b1,
                      target: TARGET_OVERFLOW,
                      op: FILL_RECORD,
                      last: 1'b0,
                      overflow: 1'b0,
                      close: 1'b0
                  };
                  if (count_done) begin
                    frame_next.state = FRAME_CLOSE_OVERFLOW;
                  end
                end
              end
            end

            default: begin
              take = 1'b1;
              drop = 1'b1;
            end
          endcase
        end
      end
    endcase
  end

  assign event_bus.ready = take;

  // protected state
  khb_tmr_reg #(
      .WIDTH($bits(frame_t)),
      .TRIPLICATE(TRIPLICATE)
  ) u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .next(frame_next),
      .value(frame),
      .disagree(frame_disagree)
  );

  khb_tmr_reg #(
      .WIDTH($bits(request_t)),
      .TRIPLICATE(TRIPLICATE)
  ) u_request (
      .clk(clk),
      .rst_n(rst_n),
      .next(request_next),
      .value(request),
      .disagree(request_disagree)
  );

  khb_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b1),
      .TRIPLICATE(TRIPLICATE)
  ) u_mode (
      .clk(clk),
      .rst_n(rst_n),
      .next(mode_next),
      .value(mode),
      .disagree(mode_disagree)
  );

  assign compress_active = mode;
  assign mode_pending = compress_request != mode;
  assign vote_disagree = frame_disagree || request_disagree || mode_disagree;

  logic unused_fields;
  assign unused_fields = ^{
      header.word_type,
      header.tag,
      header.reserved,
      summary.word_type,
      summary.tag,
      summary.uncorrectable,
      summary.trigger_lost,
      summary.crossing_lost,
      summary.reserved,
      summary.truncated,
      record_word.word_type,
      record_word.reserved
  };

  // request data
  always_ff @(posedge clk) begin
    if (load) begin
      request_word   <= word_next;
      request_record <= record_next;
      request_error  <= error_next;
    end
  end

  // A summary for a context takes its count from the voted frame, as a bypassed one does below.
  always_comb begin
    fill_word = request_word;
    if (request.op == FILL_SUMMARY) begin
      fill_word.record_count = frame.announced;
    end
  end

  assign fill_bus.valid = request.valid && request.target == TARGET_FILL;
  assign fill_bus.op = request.op;
  assign fill_bus.word = fill_word;
  assign fill_bus.record = request_record;
  assign fill_bus.last = request.last;
  assign fill_bus.error = request_error;
  assign fill_bus.overflow = request.overflow;

  assign overflow_bus.valid = request.valid && request.target == TARGET_OVERFLOW;
  assign overflow_bus.close = request.close;
  assign overflow_bus.record = request_record;

  // A bypassed word takes its type from the voted op, and a summary its count from the voted
  // frame, which holds it until the next summary is loaded and so while this one waits.
  always_comb begin
    bypass_word = request_word;
    unique case (request.op)
      FILL_HEADER: bypass_word.word_type = WORD_HEADER;
      FILL_SUMMARY: begin
        bypass_word.word_type = WORD_SUMMARY;
        bypass_word.record_count = frame.announced;
      end
      default: bypass_word.word_type = WORD_RECORD;
    endcase
  end

  assign bypass_bus.valid = request.valid && request.target == TARGET_BYPASS;
  assign bypass_bus.whole = 1'b1;
  assign bypass_bus.data = bypass_word;
  assign bypass_bus.length = '0;
  assign bypass_bus.last = 1'b0;

  // counter pulses
  // A record that failed its check and goes to a context is stored with a failed parity, and the
  // emitter counts it when it sends the raw field. Counting it here as well would count it twice.
  assign context_error = record_taken && mode && frame.state == FRAME_RECORDS && event_bus.error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_in <= 1'b0;
      overflow_record <= 1'b0;
      format_error <= 1'b0;
      parity_error <= 1'b0;
    end else begin
      record_in <= record_taken;
      overflow_record <= overflow_taken;
      format_error <= drop || cut;
      parity_error <= take && event_bus.error && !context_error;
    end
  end

endmodule
