// Re-search window requests of the sweep sequencer and the constants of each window.
module lr_sweep_window
  import lr_pkg::*;
#(
    parameter int unsigned LANES = 4,
    parameter int unsigned SEGMENT_STEPS = SEG_STEPS
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,

    // Job constants
    input logic [POINTS_W-1:0] points,
    input logic [SETTLE_W-1:0] settle,
    input logic [ DWELL_W-1:0] dwell,
    input logic [        15:0] total_points,  // recorded span of a search
    input logic                track,

    // Requests
    input  logic    req_valid,
    input  window_t req_data,
    output logic    req_ready,
    output logic    windows_on,
    input  logic    seg_waiting,  // the segment side is between windows
    input  logic    plan_waiting,

    // Window constants
    output logic                     go,             // constants valid, the window starts
    output logic [       SLOT_W-1:0] slot,
    output logic [       FREQ_W-1:0] start_freq,
    output logic                     final_window,   // last window of its pass
    output logic [       SLOT_W-1:0] first_pos,
    output logic [       STEP_W-1:0] first_step,
    output logic [             15:0] count,          // points measured after clipping
    output logic [  SEG_INDEX_W-1:0] last_segment,
    output logic [              4:0] last_steps,
    output logic [REPEAT_LOG2_W-1:0] repeats_log2,
    output logic [     SETTLE_W-1:0] settle_cycles,
    output logic [             15:0] dwell_cycles
);

  localparam int unsigned LANES_LOG2 = $clog2(LANES);
  localparam int unsigned POS_BITS = SLOT_W;

  typedef enum logic [1:0] {
    WIN_IDLE,
    WIN_OFFSET,
    WIN_CLIP,
    WIN_GO
  } win_state_e;

  win_state_e                state;
  logic       [         1:0] bit_index;
  logic       [        15:0] grid_offset;  // first_pos * P + first_step
  logic       [        15:0] points_shift;
  logic       [POINTS_W-1:0] request_points;
  logic       [        15:0] remaining;
  logic                      take;

  assign req_ready = (state == WIN_IDLE) && seg_waiting && !plan_waiting;
  assign take = req_valid && req_ready;
  assign go = (state == WIN_GO);
  assign remaining = total_points - grid_offset;

  always_comb begin
    last_segment = SEG_INDEX_W'((count - 1'b1) >> $clog2(SEGMENT_STEPS));
    last_steps   = {1'b0, 4'(count[3:0] - 4'd1) & 4'(SEGMENT_STEPS - 1)} + 5'd1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      state          <= WIN_IDLE;
      windows_on     <= 1'b0;
      bit_index      <= '0;
      grid_offset    <= '0;
      points_shift   <= '0;
      request_points <= '0;
      slot           <= '0;
      start_freq     <= '0;
      final_window   <= 1'b0;
      first_pos      <= '0;
      first_step     <= '0;
      count          <= '0;
      repeats_log2   <= '0;
      settle_cycles  <= '0;
      dwell_cycles   <= '0;
    end else begin
      case (state)
        WIN_IDLE: begin
          if (take) begin
            state          <= WIN_OFFSET;
            windows_on     <= 1'b1;
            bit_index      <= '0;
            grid_offset    <= 16'(req_data.first_step);
            points_shift   <= 16'(points);
            request_points <= req_data.points;
            slot           <= req_data.slot;
            start_freq     <= req_data.start;
            final_window   <= req_data.last;
            first_pos      <= req_data.first_pos;
            first_step     <= req_data.first_step;
            repeats_log2   <= req_data.repeats_log2;
            dwell_cycles   <= 16'(dwell >> LANES_LOG2) << req_data.repeats_log2;
          end
        end

        // Shift and add over the bits of first_pos, to avoid a multiplier
        WIN_OFFSET: begin
          if (first_pos[bit_index]) begin
            grid_offset <= grid_offset + points_shift;
          end
          points_shift <= points_shift << 1;
          bit_index <= bit_index + 1'b1;
          if (bit_index == 2'(POS_BITS - 1)) begin
            state <= WIN_CLIP;
          end
          if (dwell_cycles < 16'(MIN_STEP_CYCLES)) begin
            settle_cycles <= (settle > SETTLE_W'(MIN_STEP_CYCLES - dwell_cycles)) ?
                settle : SETTLE_W'(MIN_STEP_CYCLES - dwell_cycles);
          end else begin
            settle_cycles <= settle;
          end
        end

        WIN_CLIP: begin
          state <= WIN_GO;
          if (!track && (remaining < 16'(request_points))) begin
            count <= remaining;
          end else begin
            count <= 16'(request_points);
          end
        end

        default: state <= WIN_IDLE;
      endcase
    end
  end

endmodule
