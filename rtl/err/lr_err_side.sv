// Job end sequencing, error counters and end records of one side.
module lr_err_side
  import lr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job
    input  logic                     start,
    input  logic                     active,
    input  logic         [TAG_W-1:0] tag,
    input  logic         [     31:0] watchdog,
    input  logic                     abort,
    output logic                     halt,
    output logic                     done,
    output done_status_e             status,
    output logic                     halted,

    // End conditions
    input logic                         chain_done,
    input logic                         desc_error,
    input logic                         rings_ready,       // every ring of the side set up
    input logic                         record_ring_ready,
    input logic                         program_error,
    input prog_error_t                  program_cause,
    input logic                         rings_idle,        // every ring the side writes
    input logic                         record_ring_idle,
    input logic                         units_idle,        // registered, no unit of the side can still act
    input logic                         axi_error,
    input axi_resp_e                    axi_resp,
    input logic        [AXI_ADDR_W-1:0] axi_addr,
    input logic                         bus_fault,
    input logic                         fifo_overflow,
    input logic                         cand_overflow,

    // Counted events
    input logic         point_accepted,
    input point_flags_t point_flags,
    input logic         cand_accepted,
    input logic         segment_retry,
    input logic         segment_flagged,

    // End records
    output logic      rec_valid,
    input  logic      rec_ready,
    output rec_beat_t rec_data
);

  localparam int unsigned GUARD_CYCLES = 16;
  localparam int unsigned GUARD_W = $clog2(GUARD_CYCLES + 1);
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned CAND_COUNT_W = 16;  // the done header's information field
  localparam int unsigned END_BEATS = REC_ERROR_WORDS + REC_DONE_WORDS;
  localparam logic [2:0] LAST_ERROR_BEAT = 3'(REC_ERROR_WORDS - 1);
  localparam logic [2:0] LAST_DONE_BEAT = 3'(END_BEATS - 1);

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_RUN,
    STATE_DRAIN,
    STATE_WAIT_RINGS,
    STATE_RECORDS,
    STATE_SETTLE,
    STATE_WAIT_WRITTEN
  } state_e;

  state_e               state;
  logic   [GUARD_W-1:0] guard;
  logic                 guard_done;
  logic   [        2:0] beat;
  logic                 collecting;
  logic                 running;
  logic                 ending;  // end records handed over or waiting to land

  assign guard_done = (guard == '0);
  assign collecting = (state == STATE_RUN) || (state == STATE_DRAIN) || (state == STATE_WAIT_RINGS);
  assign running = (state == STATE_RUN);
  assign ending = (state == STATE_RECORDS) || (state == STATE_SETTLE) ||
      (state == STATE_WAIT_WRITTEN);

  // RING CHECK
  // A ring left at size 0 is found in the start cycle and reported in the
  // next one, the cycle in which a refused descriptor is reported.
  logic ring_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_error <= 1'b0;
    end else begin
      ring_error <= start && !rings_ready;
    end
  end

  // CYCLES
  // The saturation flag and the carry into the upper half are formed a cycle
  // ahead, so that the count's enable waits for no 32-bit compare.
  localparam int unsigned HALF_W = 16;

  logic [      31:0] cycles;
  logic [HALF_W-1:0] cycles_low;
  logic [HALF_W-1:0] cycles_high;
  logic              low_full;  // cycles_low is all ones
  logic              cycles_full;  // cycles is all ones

  assign cycles = {cycles_high, cycles_low};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles_low  <= '0;
      cycles_high <= '0;
      low_full    <= 1'b0;
      cycles_full <= 1'b0;
    end else if (start) begin
      cycles_low  <= HALF_W'(1);
      cycles_high <= '0;
      low_full    <= 1'b0;
      cycles_full <= 1'b0;
    end else if (active && !cycles_full) begin
      cycles_low  <= cycles_low + 1'b1;
      low_full    <= (cycles_low == {{(HALF_W - 1) {1'b1}}, 1'b0});
      cycles_full <= (cycles == 32'hFFFF_FFFE);
      if (low_full) begin
        cycles_high <= cycles_high + 1'b1;
      end
    end
  end

  // BUS FAULT
  // The DMA may report the fault for one cycle only, and it holds until
  // reset, so it is kept here.
  logic bus_fault_held;
  logic bus_fault_level;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_fault_held <= 1'b0;
    end else if (bus_fault) begin
      bus_fault_held <= 1'b1;
    end
  end

  assign bus_fault_level = bus_fault || bus_fault_held;

  // WATCHDOG AND LATE END
  // At W a job is halted in every state before its end records, also when
  // its normal end meets that cycle, so that a record left half written in a
  // ring is dropped and the end records can follow. A job that has not ended
  // another W cycles later ends without its records.
  logic              deadline;
  logic              watchdog_fired;
  logic              watchdog_on;  // W is not zero
  logic              overdue;
  logic [HALF_W-1:0] left_low;
  logic [HALF_W-1:0] left_high;
  logic              left_low_zero;  // left_low is zero
  logic              left_one;  // cycle W, or cycle 2 W once overdue
  logic              late_end;
  logic              abort_late;
  logic              abort_held;
  logic              units_wait;
  logic              give_up;

  // The descriptor is held from the start cycle on, and no deadline comes
  // before the cycle after it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watchdog_on <= 1'b0;
    end else begin
      watchdog_on <= (watchdog != '0);
    end
  end

  assign deadline = active && !overdue && (state != STATE_IDLE) && watchdog_on && left_one;

  // One down count takes W at the start and again at the deadline, and is
  // at one in cycle W and in cycle 2 W. It is loaded from the descriptor
  // without arithmetic, and its flags are formed a cycle ahead, so that
  // neither the deadline nor the count waits for a 32-bit compare or carry.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_low      <= '0;
      left_high     <= '0;
      left_low_zero <= 1'b1;
      left_one      <= 1'b0;
    end else if (start || deadline) begin
      {left_high, left_low} <= watchdog;
      left_low_zero         <= (watchdog[HALF_W-1:0] == '0);
      left_one              <= (watchdog == 32'd1);
    end else if (active && !left_one) begin
      left_low      <= left_low - 1'b1;
      left_low_zero <= (left_low == HALF_W'(1));
      left_one      <= ({left_high, left_low} == 32'd2);
      if (left_low_zero) begin
        left_high <= left_high - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      overdue <= 1'b0;
    end else if (deadline) begin
      overdue <= 1'b1;
    end
  end

  assign watchdog_fired = deadline && collecting && !bus_fault_level;
  assign late_end = overdue && left_one && (state != STATE_IDLE);
  assign abort_late = abort && (ending || (collecting && halted));

  // A late abort that finds a unit still busy in the drain is held until the
  // unit is idle, so that no tone table commit of the job follows its done.
  // The late end at 2 W is not held, because a halt at W leaves the units
  // far more than their drain time.
  assign units_wait = (state == STATE_DRAIN) && !units_idle;
  assign give_up = late_end || ((abort_late || abort_held) && !units_wait);

  always_ff @(posedge clk) begin
    if (!rst_n || start || give_up) begin
      abort_held <= 1'b0;
    end else if (abort_late) begin
      abort_held <= 1'b1;
    end
  end

  // END CAUSES
  // Bus fault first, because the DMA can no longer write anything. A host
  // abort is taken in every state. The first one halts the job, also after
  // its normal end. One that finds the job halted or its end records started
  // ends the job, since its rings may never drain.
  logic         fault_now;
  logic         unit_error;
  logic         cause_now;
  done_status_e cause_status;
  done_status_e late_status;

  assign fault_now = !halted && collecting && (bus_fault_level || axi_error);
  assign unit_error = running && !chain_done && (desc_error || ring_error || program_error);
  assign cause_now = fault_now || unit_error || watchdog_fired || (abort && collecting && !halted);

  always_comb begin
    if (halted) begin
      cause_status = status;
    end else if (bus_fault_level) begin
      cause_status = DONE_BUS_FAULT;
    end else if (axi_error) begin
      cause_status = DONE_AXI_ERROR;
    end else if (unit_error && desc_error) begin
      cause_status = DONE_DESC_ERROR;
    end else if (unit_error && ring_error) begin
      cause_status = DONE_RING;
    end else if (unit_error && program_error) begin
      cause_status = DONE_PROGRAM;
    end else if (watchdog_fired) begin
      cause_status = DONE_WATCHDOG;
    end else begin
      cause_status = DONE_HOST_ABORT;
    end
  end

  always_comb begin
    if (status != DONE_OK) begin
      late_status = status;
    end else if (late_end) begin
      late_status = DONE_WATCHDOG;
    end else begin
      late_status = DONE_HOST_ABORT;
    end
  end

  // STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state  <= STATE_IDLE;
      guard  <= '0;
      beat   <= '0;
      halt   <= 1'b0;
      halted <= 1'b0;
      done   <= 1'b0;
      status <= DONE_OK;
    end else begin
      halt <= 1'b0;
      done <= 1'b0;
      if (!guard_done) begin
        guard <= guard - 1'b1;
      end

      if (give_up) begin
        halt   <= 1'b1;
        halted <= 1'b1;
        done   <= 1'b1;
        status <= late_status;
        state  <= STATE_IDLE;
      end else if (cause_now) begin
        halt   <= 1'b1;
        halted <= 1'b1;
        status <= cause_status;
        guard  <= GUARD_W'(GUARD_CYCLES);
        state  <= STATE_DRAIN;
      end else if (abort_late) begin
        halt <= 1'b1;
      end else begin
        case (state)
          STATE_IDLE: begin
            if (start) begin
              halted <= 1'b0;
              status <= DONE_OK;
              state  <= STATE_RUN;
            end
          end
          STATE_RUN: begin
            if (chain_done) begin
              guard <= GUARD_W'(GUARD_CYCLES);
              state <= STATE_DRAIN;
            end
          end
          STATE_DRAIN: begin
            if (guard_done && units_idle) begin
              state <= STATE_WAIT_RINGS;
            end
          end
          STATE_WAIT_RINGS: begin
            if (bus_fault_level || !record_ring_ready) begin
              halt  <= 1'b1;
              done  <= 1'b1;
              state <= STATE_IDLE;
            end else if (rings_idle) begin
              beat  <= '0;
              state <= STATE_RECORDS;
            end
          end
          STATE_RECORDS: begin
            if (bus_fault_level) begin
              halt  <= 1'b1;
              done  <= 1'b1;
              state <= STATE_IDLE;
            end else if (rec_ready) begin
              if (beat == LAST_DONE_BEAT) begin
                guard <= GUARD_W'(GUARD_CYCLES);
                state <= STATE_SETTLE;
              end else begin
                beat <= beat + 3'd1;
              end
            end
          end
          STATE_SETTLE: begin
            if (guard_done) begin
              state <= STATE_WAIT_WRITTEN;
            end
          end
          default: begin
            if (bus_fault_level) begin
              halt  <= 1'b1;
              done  <= 1'b1;
              state <= STATE_IDLE;
            end else if (record_ring_idle) begin
              done  <= 1'b1;
              state <= STATE_IDLE;
            end
          end
        endcase
      end
    end
  end

  // COUNTERS
  logic [COUNT_W-1:0] count_adc_over;
  logic [COUNT_W-1:0] count_dac_clip;
  logic [COUNT_W-1:0] count_gap;
  logic [COUNT_W-1:0] count_unlock;
  logic [COUNT_W-1:0] count_clamp;
  logic [COUNT_W-1:0] count_retries;
  logic [COUNT_W-1:0] count_flagged;
  logic [COUNT_W-1:0] count_cand_overflow;
  logic [COUNT_W-1:0] count_points;
  logic [CAND_COUNT_W-1:0] count_cands;
  logic [31:0] end_cycles;

  function automatic logic [COUNT_W-1:0] bump(logic [COUNT_W-1:0] value, logic event_seen);
    return (event_seen && (value != '1)) ? value + 1'b1 : value;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      count_adc_over      <= '0;
      count_dac_clip      <= '0;
      count_gap           <= '0;
      count_unlock        <= '0;
      count_clamp         <= '0;
      count_retries       <= '0;
      count_flagged       <= '0;
      count_cand_overflow <= '0;
      count_points        <= '0;
      count_cands         <= '0;
    end else if (collecting) begin
      count_adc_over      <= bump(count_adc_over, point_accepted && point_flags.adc_over);
      count_dac_clip      <= bump(count_dac_clip, point_accepted && point_flags.dac_clip);
      count_gap           <= bump(count_gap, point_accepted && point_flags.gap);
      count_unlock        <= bump(count_unlock, point_accepted && point_flags.unlock);
      count_clamp         <= bump(count_clamp, point_accepted && point_flags.clamp);
      count_retries       <= bump(count_retries, segment_retry);
      count_flagged       <= bump(count_flagged, segment_flagged);
      count_cand_overflow <= bump(count_cand_overflow, cand_overflow);
      count_points        <= bump(count_points, point_accepted);
      if (cand_accepted && (count_cands != '1)) begin
        count_cands <= count_cands + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_cycles <= '0;
    end else if (state == STATE_WAIT_RINGS) begin
      end_cycles <= cycles;
    end
  end

  // SEEN FLAGS
  logic                         seen_host_abort;
  logic                         seen_cand_overflow;
  logic                         seen_fifo_overflow;
  logic                         seen_desc_error;
  logic                         seen_ring_error;
  logic                         seen_watchdog;
  logic                         seen_bus_fault;
  logic                         seen_axi_error;
  prog_error_t                  seen_program;
  axi_resp_e                    first_axi_resp;
  logic        [AXI_ADDR_W-1:0] first_axi_addr;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      seen_host_abort    <= 1'b0;
      seen_cand_overflow <= 1'b0;
      seen_fifo_overflow <= 1'b0;
      seen_desc_error    <= 1'b0;
      seen_ring_error    <= 1'b0;
      seen_watchdog      <= 1'b0;
      seen_bus_fault     <= 1'b0;
      seen_axi_error     <= 1'b0;
      seen_program       <= '0;
      first_axi_resp     <= AXI_OKAY;
      first_axi_addr     <= '0;
    end else if (collecting) begin
      seen_host_abort    <= seen_host_abort || abort;
      seen_cand_overflow <= seen_cand_overflow || cand_overflow;
      seen_fifo_overflow <= seen_fifo_overflow || fifo_overflow;
      seen_desc_error    <= seen_desc_error || (running && desc_error);
      seen_ring_error    <= seen_ring_error || (running && ring_error);
      seen_watchdog      <= seen_watchdog || watchdog_fired;
      seen_bus_fault     <= seen_bus_fault || bus_fault_level;
      seen_axi_error     <= seen_axi_error || axi_error;
      if (running && program_error) begin
        seen_program <= seen_program | program_cause;
      end
      if (axi_error && !seen_axi_error) begin
        first_axi_resp <= axi_resp;
        first_axi_addr <= axi_addr;
      end
    end
  end

  // RECORD BEATS
  rec_header_t error_header;
  rec_header_t done_header;
  logic [63:0] beat_word;

  always_comb begin
    error_header        = '0;
    error_header.kind   = REC_ERROR;
    error_header.length = 8'(REC_ERROR_WORDS);
    error_header.tag    = tag;
    done_header         = '0;
    done_header.kind    = REC_DONE;
    done_header.length  = 8'(REC_DONE_WORDS);
    done_header.tag     = tag;
    done_header.info    = count_cands;
  end

  always_comb begin
    case (beat)
      3'd0: beat_word = error_header;
      3'd1: beat_word = {count_unlock, count_gap, count_dac_clip, count_adc_over};
      3'd2: beat_word = {count_cand_overflow, count_flagged, count_retries, count_clamp};
      3'd3: begin
        beat_word = {
          17'b0,
          seen_ring_error,
          seen_program,
          seen_host_abort,
          seen_cand_overflow,
          seen_fifo_overflow,
          seen_desc_error,
          seen_watchdog,
          seen_bus_fault,
          seen_axi_error,
          first_axi_resp,
          first_axi_addr
        };
      end
      3'd4: beat_word = done_header;
      default: beat_word = {end_cycles, count_points, 12'b0, status};
    endcase
  end

  assign rec_valid     = (state == STATE_RECORDS);
  assign rec_data.data = beat_word;
  assign rec_data.last = (beat == LAST_ERROR_BEAT) || (beat == LAST_DONE_BEAT);

  // UNUSED
  logic unused_flags;
  assign unused_flags = ^{point_flags.retried, point_flags.flagged, point_flags.reserved};

endmodule
