// Descriptor check and per-job constants of the sweep sequencer.
module lr_sweep_setup
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16,
    parameter int unsigned LANES = 4,
    parameter int unsigned SEGMENT_STEPS = SEG_STEPS
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,
    input job_type_e kind,
    input logic comb,
    input logic [REPEAT_LOG2_W-1:0] repeats_log2,
    input logic [NUM_SLOTS-1:0] slot_mask,
    input logic [POINTS_W-1:0] points,
    input logic [FREQ_W-1:0] step,
    input logic [SETTLE_W-1:0] settle,
    input logic [DWELL_W-1:0] dwell,
    input logic design_list,  // match against the design list
    input logic [FREQ_W-1:0] tolerance,  // the job's shadowed TOLERANCE
    input logic fit,  // track job with the circle fit
    output logic done,  // constants valid, job accepted
    output logic error,  // descriptor refused
    output logic [NUM_SLOTS-1:0] slots,
    output logic [SLOT_W:0] slot_count,
    output logic [NUM_SLOTS-1:0][SLOT_W-1:0] pos_slot,  // slot at each comb position
    output logic [NUM_SLOTS-1:0][FREQ_W-1:0] offset,  // frequency offset of each slot
    output logic track,  // one window per masked slot
    output logic [FREQ_W-1:0] half_span,  // P / 2 steps, a track window's centre
    output logic [15:0] total_points,
    output logic [SETTLE_W-1:0] settle_cycles,
    output logic [15:0] dwell_cycles,
    output logic [SEG_INDEX_W-1:0] last_segment,
    output logic [4:0] last_steps  // steps in the last segment
);

  localparam int unsigned LANES_LOG2 = $clog2(LANES);
  localparam int unsigned SPAN_STEPS = POINTS_W;
  localparam int unsigned COUNT_W = $clog2(NUM_SLOTS);
  localparam int unsigned MAX_TRACK_POINTS = 512;

  typedef enum logic [2:0] {
    SETUP_IDLE,
    SETUP_SPAN,
    SETUP_OFFSET,
    SETUP_CHECK,
    SETUP_HOLD
  } setup_state_e;

  setup_state_e                 state;
  logic         [          3:0] count;
  logic         [   FREQ_W-1:0] span;  // P * step, the comb sub-band width
  logic                         track_bad;
  logic         [   FREQ_W-1:0] offset_acc;
  logic         [   SLOT_W-1:0] pos_acc;
  logic         [NUM_SLOTS-1:0] valid_mask;
  logic         [NUM_SLOTS-1:0] lowest;
  logic         [     SLOT_W:0] popcount;

  // SLOT SELECTION
  always_comb begin
    valid_mask = slot_mask;
    lowest = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (valid_mask[slot]) begin
        lowest = '0;
        lowest[slot] = 1'b1;
      end
    end
  end

  always_comb begin
    popcount = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      popcount = popcount + (SLOT_W + 1)'(slots[slot]);
    end
  end

  // DESCRIPTOR RULES
  logic [$clog2(DWELL_W)-1:0] dwell_log2;
  logic [FREQ_W-1:0] grid_mask;
  logic dwell_pow2;
  logic points_bad;
  logic dwell_bad;
  logic repeats_bad;
  logic mask_bad;
  logic comb_bad;
  logic kind_bad;
  logic design_bad;
  logic fit_bad;
  logic refuse;
  logic [3:0] tail_steps;
  logic [FREQ_W-1:0] step_shift;  // step times 2 to the bit of P in use
  logic [POINTS_W-1:0] points_shift;

  assign tail_steps = (points[3:0] - 4'd1) & 4'(SEGMENT_STEPS - 1);

  always_comb begin
    dwell_log2 = '0;
    for (int bit_index = 0; bit_index < DWELL_W; bit_index++) begin
      if (dwell[bit_index]) begin
        dwell_log2 = ($clog2(DWELL_W))'(bit_index);
      end
    end
  end

  // The comb grid is fs / dwell, which is 2^32 >> log2(dwell) in frequency words.
  assign grid_mask = {FREQ_W{1'b1}} >> dwell_log2;
  assign dwell_pow2 = (dwell != '0) && ((dwell & (dwell - 1'b1)) == '0);
  assign points_bad = (points == '0) || (points > POINTS_W'(MAX_POINTS));
  assign dwell_bad = (dwell == '0) || (dwell > DWELL_W'(MAX_DWELL)) ||
      (dwell[LANES_LOG2-1:0] != '0);
  assign repeats_bad = repeats_log2 > REPEAT_LOG2_W'(MAX_REPEAT_LOG2);
  assign mask_bad = (valid_mask == '0);
  assign comb_bad = comb && !track && ((points < POINTS_W'(MIN_COMB_POINTS)) || !dwell_pow2 ||
      ((span & grid_mask) != '0));
  assign kind_bad = (kind != JOB_SEARCH) && (kind != JOB_TRACK);
  assign track_bad = track && (points > POINTS_W'(MAX_TRACK_POINTS));
  assign design_bad = (kind == JOB_SEARCH) && design_list && (tolerance == '0);
  assign fit_bad = track && fit && (points < POINTS_W'(FIT_MIN_POINTS));
  assign refuse = points_bad || dwell_bad || repeats_bad || mask_bad || comb_bad || kind_bad ||
      track_bad || design_bad || fit_bad;

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= SETUP_IDLE;
      count <= '0;
      span <= '0;
      half_span <= '0;
      track <= 1'b0;
      offset_acc <= '0;
      pos_acc <= '0;
      slots <= '0;
      slot_count <= '0;
      pos_slot <= '0;
      offset <= '0;
      total_points <= '0;
      step_shift <= '0;
      points_shift <= '0;
      settle_cycles <= '0;
      dwell_cycles <= '0;
      last_segment <= '0;
      last_steps <= '0;
      done <= 1'b0;
      error <= 1'b0;
    end else begin
      done  <= 1'b0;
      error <= 1'b0;
      if (start) begin
        state <= SETUP_SPAN;
        count <= '0;
        span <= '0;
        half_span <= '0;
        track <= (kind == JOB_TRACK);
        offset_acc <= '0;
        pos_acc <= '0;
        slots <= (comb || (kind == JOB_TRACK)) ? valid_mask : lowest;
        pos_slot <= '0;
        offset <= '0;
        total_points <= '0;
        step_shift <= step;
        points_shift <= points;
      end else begin
        case (state)
          SETUP_SPAN: begin
            // Shift and add, one bit of P per cycle, to avoid a wide multiplier.
            if (points_shift[0]) begin
              span <= span + step_shift;
            end
            if (points_shift[1]) begin
              half_span <= half_span + step_shift;
            end
            step_shift   <= step_shift << 1;
            points_shift <= points_shift >> 1;
            if (count == 4'(SPAN_STEPS - 1)) begin
              state <= SETUP_OFFSET;
              count <= '0;
            end else begin
              count <= count + 1'b1;
            end
            slot_count   <= track ? (SLOT_W + 1)'(1) : popcount;
            dwell_cycles <= 16'(dwell >> LANES_LOG2) << repeats_log2;
            last_segment <= SEG_INDEX_W'((points - 1'b1) >> $clog2(SEGMENT_STEPS));
            last_steps   <= {1'b0, tail_steps} + 5'd1;
          end

          SETUP_OFFSET: begin
            offset[count[COUNT_W-1:0]] <= track ? '0 : offset_acc;
            if (slots[count[COUNT_W-1:0]]) begin
              total_points <= total_points + 16'(points);
              offset_acc <= offset_acc + span;
              pos_slot[pos_acc[COUNT_W-1:0]] <= count;
              pos_acc <= pos_acc + 1'b1;
            end
            if (count == 4'(NUM_SLOTS - 1)) begin
              state <= SETUP_CHECK;
            end
            count <= count + 1'b1;
            if (dwell_cycles < 16'(MIN_STEP_CYCLES)) begin
              settle_cycles <= (settle > SETTLE_W'(MIN_STEP_CYCLES - dwell_cycles)) ?
                  settle : SETTLE_W'(MIN_STEP_CYCLES - dwell_cycles);
            end else begin
              settle_cycles <= settle;
            end
          end

          SETUP_CHECK: begin
            state <= SETUP_HOLD;
            done  <= !refuse;
            error <= refuse;
          end

          default: ;
        endcase
      end
    end
  end

endmodule
