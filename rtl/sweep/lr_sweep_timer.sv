// Settle, dwell and dump timing of one sweep step in ADC port time.
module lr_sweep_timer
  import lr_pkg::*;
#(
    parameter int unsigned TONE_LATENCY,  // D_TONE, step settings to the DAC port
    localparam int unsigned LEAD_W = $clog2(TONE_LATENCY + 1)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                flush,
    input  logic                launch,         // first cycle of the step follows
    input  logic                cancel,         // drop the step before its dump
    input  logic [SETTLE_W-1:0] settle_cycles,
    input  logic [        15:0] dwell_cycles,   // repeats times dwell over lanes
    output logic                flag_first,
    output logic                flag_en,
    output logic                acc_first,
    output logic                acc_en,
    output logic                dump,
    output logic                measuring       // settle or dwell in progress
);

  typedef enum logic [1:0] {
    TIMER_IDLE,
    TIMER_SETTLE,
    TIMER_DWELL,
    TIMER_DUMP
  } timer_state_e;

  timer_state_e              state;
  logic         [      15:0] count;
  logic                      step_first;
  logic                      dwell_first;
  logic         [LEAD_W-1:0] lead;  // cycles until the step's settings are on the DAC port

  // The clip flag covers the step's own DAC beats only: from TONE_LATENCY cycles
  // after its first settle cycle, when its frequencies and attenuation reach the
  // DAC port, to its last integrated beat. Before then the port still plays the
  // previous step. A settle shorter than that opens the flag with the dwell, so
  // every integrated beat stays covered.
  assign measuring = (state == TIMER_SETTLE) || (state == TIMER_DWELL);
  assign flag_first = step_first && !cancel;
  assign flag_en = (((state == TIMER_SETTLE) && (lead == '0)) || (state == TIMER_DWELL)) &&
      !(step_first && cancel);
  assign acc_en = (state == TIMER_DWELL) && !(step_first && cancel);
  assign acc_first = dwell_first && !(step_first && cancel);
  assign dump = (state == TIMER_DUMP);

  always_ff @(posedge clk) begin
    if (!rst_n || flush || cancel) begin
      lead <= '0;
    end else if (launch) begin
      lead <= LEAD_W'(TONE_LATENCY);
    end else if (lead != '0) begin
      lead <= lead - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state       <= TIMER_IDLE;
      count       <= '0;
      step_first  <= 1'b0;
      dwell_first <= 1'b0;
    end else if (cancel) begin
      state       <= TIMER_IDLE;
      step_first  <= 1'b0;
      dwell_first <= 1'b0;
    end else if (launch) begin
      step_first <= 1'b1;
      if (settle_cycles != '0) begin
        state       <= TIMER_SETTLE;
        count       <= settle_cycles - 1'b1;
        dwell_first <= 1'b0;
      end else begin
        state       <= TIMER_DWELL;
        count       <= dwell_cycles - 1'b1;
        dwell_first <= 1'b1;
      end
    end else begin
      step_first  <= 1'b0;
      dwell_first <= 1'b0;
      case (state)
        TIMER_SETTLE: begin
          count <= count - 1'b1;
          if (count == '0) begin
            state       <= TIMER_DWELL;
            count       <= dwell_cycles - 1'b1;
            dwell_first <= 1'b1;
          end
        end

        TIMER_DWELL: begin
          count <= count - 1'b1;
          if (count == '0) begin
            state <= TIMER_DUMP;
          end
        end

        TIMER_DUMP: state <= TIMER_IDLE;

        default: ;
      endcase
    end
  end

endmodule
