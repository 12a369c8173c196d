// Plans one re-search window on the sweep grid around a design frequency, with serial arithmetic.
module lr_assign_window
  import lr_pkg::*;
  import lr_assign_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      clear,
    input  logic                                      plan,          // start with the fields below
    input  logic                  [       FREQ_W-1:0] design_freq,
    input  logic                                      last,
    input  logic                  [       FREQ_W-1:0] sweep_start,
    input  logic                  [       FREQ_W-1:0] sweep_step,
    input  logic                  [     POINTS_W-1:0] points,        // P
    input  logic                  [       GRID_W-1:0] grid_points,   // G = K P
    input  logic                  [       SLOT_W-1:0] slot,
    input  logic                  [REPEAT_LOG2_W-1:0] repeats_log2,
    output logic                                      busy,
           lr_window_if.requester                     windows
);

  localparam int unsigned QUOT_W = FREQ_W;
  localparam int unsigned POS_BITS = SLOT_W;  // quotient bits of g0 / P

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_DISTANCE,
    STATE_DIVIDE,
    STATE_ROUND,
    STATE_CLIP,
    STATE_POSITION,
    STATE_START,
    STATE_SEND
  } state_e;

  state_e                state;
  logic   [  FREQ_W-1:0] remainder;
  logic   [  QUOT_W-1:0] quotient;
  logic   [  FREQ_W-1:0] dividend;
  logic   [  FREQ_W-1:0] magnitude;  // |step|, 2^31 for a step word of 2^31
  logic                  downward;
  logic                  behind;
  logic   [         5:0] bit_count;
  logic   [  GRID_W-1:0] nearest;
  logic   [  GRID_W-1:0] first;
  logic   [  GRID_W-1:0] position_rest;
  logic   [POS_BITS-1:0] position;
  logic   [  GRID_W-1:0] multiplier;
  logic   [  FREQ_W-1:0] addend;
  logic   [  FREQ_W-1:0] window_start;
  logic                  window_last;
  logic   [  FREQ_W+1:0] trial;
  logic   [  GRID_W-1:0] top_index;
  logic   [  GRID_W-1:0] divisor;
  logic   [  GRID_W-1:0] clipped;

  // The dividend holds (D - start) mod 2^32 and the magnitude the step word
  // until STATE_DISTANCE negates both for a downward step. The negates take
  // registered operands to keep them off the subtractor and the descriptor
  // port. A negated -2^31 is the unsigned 2^31 the divider expects.
  assign behind = downward ? (!dividend[FREQ_W-1] && dividend != '0) : dividend[FREQ_W-1];
  assign trial = {1'b0, remainder, dividend[FREQ_W-1]} - {2'b0, magnitude};
  assign top_index = grid_points - 1'b1;
  assign divisor = GRID_W'(points) << bit_count[1:0];

  // WINDOW CLIP
  always_comb begin
    if (grid_points <= GRID_W'(RESEARCH_POINTS) || nearest < GRID_W'(WINDOW_HALF)) begin
      clipped = '0;
    end else if (nearest - GRID_W'(WINDOW_HALF) > grid_points - GRID_W'(RESEARCH_POINTS)) begin
      clipped = grid_points - GRID_W'(RESEARCH_POINTS);
    end else begin
      clipped = nearest - GRID_W'(WINDOW_HALF);
    end
  end

  // PLANNER
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state         <= STATE_IDLE;
      windows.valid <= 1'b0;
    end else begin
      case (state)
        STATE_IDLE: begin
          if (plan) begin
            window_last <= last;
            dividend    <= design_freq - sweep_start;
            downward    <= sweep_step[FREQ_W-1];
            magnitude   <= sweep_step;
            state       <= STATE_DISTANCE;
          end
        end

        // Distance along the sweep
        STATE_DISTANCE: begin
          magnitude <= downward ? -magnitude : magnitude;
          if (behind) begin
            nearest <= '0;
            state   <= STATE_CLIP;
          end else begin
            dividend  <= downward ? -dividend : dividend;
            remainder <= '0;
            quotient  <= '0;
            bit_count <= 6'(FREQ_W - 1);
            state     <= STATE_DIVIDE;
          end
        end

        // Restoring division, one quotient bit a cycle
        STATE_DIVIDE: begin
          dividend <= dividend << 1;
          if (!trial[FREQ_W+1]) begin
            remainder <= trial[FREQ_W-1:0];
            quotient  <= {quotient[QUOT_W-2:0], 1'b1};
          end else begin
            remainder <= {remainder[FREQ_W-2:0], dividend[FREQ_W-1]};
            quotient  <= {quotient[QUOT_W-2:0], 1'b0};
          end
          if (bit_count == '0) begin
            state <= STATE_ROUND;
          end else begin
            bit_count <= bit_count - 1'b1;
          end
        end

        // Round half up, then clamp to the top of the grid
        STATE_ROUND: begin
          if ({remainder, 1'b0} >= {1'b0, magnitude}) begin
            if (quotient >= QUOT_W'(top_index)) begin
              nearest <= top_index;
            end else begin
              nearest <= GRID_W'(quotient) + 1'b1;
            end
          end else if (quotient > QUOT_W'(top_index)) begin
            nearest <= top_index;
          end else begin
            nearest <= GRID_W'(quotient);
          end
          state <= STATE_CLIP;
        end

        STATE_CLIP: begin
          first         <= clipped;
          position_rest <= clipped;
          position      <= '0;
          bit_count     <= 6'(POS_BITS - 1);
          state         <= STATE_POSITION;
        end

        // Slot position and step of the first point: g0 / P by restoring
        // division with four quotient bits, because g0 is below 16 P.
        STATE_POSITION: begin
          if (position_rest >= divisor) begin
            position_rest            <= position_rest - divisor;
            position[bit_count[1:0]] <= 1'b1;
          end
          if (bit_count == '0) begin
            multiplier   <= first;
            addend       <= sweep_step;
            window_start <= sweep_start;
            state        <= STATE_START;
          end else begin
            bit_count <= bit_count - 1'b1;
          end
        end

        // Start frequency by shift and add over the bits of g0
        STATE_START: begin
          if (multiplier[0]) begin
            window_start <= window_start + addend;
          end
          multiplier <= multiplier >> 1;
          addend     <= addend << 1;
          if (multiplier == '0) begin
            windows.valid <= 1'b1;
            state         <= STATE_SEND;
          end
        end

        STATE_SEND: begin
          if (windows.ready) begin
            windows.valid <= 1'b0;
            state         <= STATE_IDLE;
          end
        end

        default: state <= STATE_IDLE;
      endcase
    end
  end

  assign busy = (state != STATE_IDLE);

  // REQUEST
  always_comb begin
    windows.data = '0;
    windows.data.slot = slot;
    windows.data.start = window_start;
    windows.data.points     = (grid_points < GRID_W'(RESEARCH_POINTS)) ?
        POINTS_W'(grid_points) : POINTS_W'(RESEARCH_POINTS);
    windows.data.first_pos = position;
    windows.data.first_step = STEP_W'(position_rest);
    windows.data.repeats_log2 = (repeats_log2 >= REPEAT_LOG2_W'(MAX_REPEAT_LOG2 - 2)) ?
        REPEAT_LOG2_W'(MAX_REPEAT_LOG2) : repeats_log2 + REPEAT_LOG2_W'(2);
    windows.data.last = window_last;
  end

endmodule
