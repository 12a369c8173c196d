// Feedback sequencer: readout shot loops and sequence programs on the readout engine.
module lr_fb_seq
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input logic clk,
    input logic rst_n,

    lr_job_if.unit            job,
    lr_pulse_cmd_if.sequencer cmd,

    // Pulse state
    input  logic [NUM_SLOTS-1:0] busy,
    output logic                 quiet,

    // Triggers
    input  logic trigger_seen,  // synchronized trigger input
    output logic trigger_out,

    // Host loads of the program memory
    input logic        host_mem_wr,
    input logic [ 1:0] host_mem_sel,
    input logic [15:0] host_mem_addr,
    input logic [31:0] host_mem_wdata,

    // Job end
    output logic        desc_error,
    output logic        finished,
    output logic        program_error,
    output prog_error_t error_cause
);

  // INSTRUCTIONS
  typedef enum logic [3:0] {
    OP_PLAY    = 4'h1,
    OP_ACQUIRE = 4'h2,
    OP_WAIT    = 4'h3,
    OP_BRANCH  = 4'h4,
    OP_TRIGGER = 4'h5,
    OP_LOOP    = 4'h6,
    OP_NEXT    = 4'h7,
    OP_END     = 4'h8
  } opcode_e;

  typedef enum logic [1:0] {
    WAIT_CYCLES  = 2'd0,
    WAIT_TRIGGER = 2'd1,
    WAIT_RESULT  = 2'd2
  } wait_mode_e;

  localparam int unsigned OPCODE_LSB = 60;
  localparam int unsigned SLOTS_LSB = 0;
  localparam int unsigned ROW_LSB = 16;
  localparam int unsigned RECORD_BIT = 26;
  localparam int unsigned LENGTH_LSB = 32;
  localparam int unsigned DELAY_LSB = 44;
  localparam int unsigned WAIT_COUNT_LSB = 0;
  localparam int unsigned WAIT_MODE_LSB = 32;
  localparam int unsigned WAIT_FREE_BIT = 34;
  localparam int unsigned SELECT_LSB = 0;
  localparam int unsigned VALUE_LSB = 16;
  localparam int unsigned TARGET_LSB = 32;
  localparam int unsigned WIDTH_LSB = 0;
  localparam int unsigned LOOP_COUNT_LSB = 0;

  localparam int unsigned ADDR_W = $clog2(PROG_DEPTH);
  localparam int unsigned WAIT_HALF_W = 16;  // lower half of the wait counter
  localparam logic [31:0] COUNT_LAST = 32'd2;  // counter value in the last cycle of an interval
  localparam int unsigned TRIGGER_W = 8;
  localparam int unsigned LOOP_COUNT_W = 16;
  localparam int unsigned STACK_DEPTH = 4;
  localparam int unsigned STACK_INDEX_W = $clog2(STACK_DEPTH);
  localparam int unsigned DEPTH_W = STACK_INDEX_W + 1;
  localparam logic [ENV_LEN_W-1:0] MAX_LENGTH = ENV_LEN_W'(ENV_ROWS);

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_RUN,
    STATE_COUNT,    // lead, timed wait, shot gap or ring-down tail
    STATE_TRIGGER,
    STATE_RESULT,
    STATE_DRAIN
  } state_e;

  state_e                 state;
  logic                   readout;
  logic   [   ADDR_W-1:0] pc;
  logic   [     ADDR_W:0] resume;  // address after a wait, top bit past the end
  logic   [         31:0] wait_count;
  logic                   wait_free;
  logic                   free_now;
  logic   [         15:0] shots_left;
  logic   [FB_MASK_W-1:0] result_mask;
  logic                   play_pending;
  logic                   acq_pending;
  logic                   trigger_prev;
  logic   [  INSTR_W-1:0] instr;

  logic   [         15:0] ringdown;
  logic                   trigger_edge;
  logic                   result_ready;

  assign ringdown     = job.cfg.ringdown;
  assign trigger_edge = trigger_seen && !trigger_prev;
  assign result_ready = !acq_pending || cmd.result_valid;

  // DECODE
  opcode_e                       opcode;
  wait_mode_e                    wait_mode;
  logic       [   NUM_SLOTS-1:0] slots_allowed;
  logic       [   NUM_SLOTS-1:0] instr_slots;
  logic       [   ENV_LEN_W-1:0] instr_length;
  logic                          length_bad;
  logic                          wait_short;  // a wait of one cycle, or of zero taken as one
  logic       [   TRIGGER_W-1:0] trigger_width;
  logic       [LOOP_COUNT_W-1:0] loop_count;
  logic                          branch_taken;

  assign opcode = opcode_e'(instr[OPCODE_LSB+:4]);
  assign wait_mode = wait_mode_e'(instr[WAIT_MODE_LSB+:2]);
  assign slots_allowed = job.desc.slot_mask[NUM_SLOTS-1:0];
  assign instr_slots = instr[SLOTS_LSB+:NUM_SLOTS] & slots_allowed;
  assign instr_length = instr[LENGTH_LSB+:ENV_LEN_W];
  assign length_bad = (instr_length == '0) || (instr_length > MAX_LENGTH);
  assign wait_short = (instr[WAIT_COUNT_LSB+1+:31] == '0);
  assign trigger_width = (instr[WIDTH_LSB+:TRIGGER_W] == '0) ? TRIGGER_W'(1) :
      instr[WIDTH_LSB+:TRIGGER_W];
  assign loop_count    = (instr[LOOP_COUNT_LSB+:LOOP_COUNT_W] == '0) ? LOOP_COUNT_W'(1) :
      instr[LOOP_COUNT_LSB+:LOOP_COUNT_W];
  assign branch_taken  = ((result_mask & instr[SELECT_LSB+:FB_MASK_W]) ==
      instr[VALUE_LSB+:FB_MASK_W]);

  // LOOP STACK
  logic [  STACK_DEPTH-1:0][      ADDR_W-1:0] stack_addr;
  logic [  STACK_DEPTH-1:0][LOOP_COUNT_W-1:0] stack_count;
  logic [      DEPTH_W-1:0]                   depth;
  logic [STACK_INDEX_W-1:0]                   top;

  assign top = STACK_INDEX_W'(depth - 1'b1);

  // DESCRIPTOR CHECK
  logic slots_ok;
  logic readout_ok;
  logic start_refused;

  assign slots_ok = (slots_allowed != '0);
  assign readout_ok = (job.desc.shots != '0) && (job.desc.shot_period != '0) &&
      (job.desc.play_length != '0) && (job.desc.play_length <= MAX_LENGTH) &&
      (job.desc.acq_length != '0) && (job.desc.acq_length <= MAX_LENGTH);
  assign start_refused = !slots_ok || ((job.desc.kind == JOB_READOUT) && !readout_ok);

  // FREE INTERVAL LENGTH
  // A wait of K cycles has free time when K - 2 >= R. The sum is formed from
  // the shadowed configuration, so only a compare follows the RAM output. A
  // wait of fewer than two cycles never reaches the counter, so the count
  // field is compared as it stands.
  logic [16:0] free_margin;
  logic        long_interval;

  assign free_margin = 17'(ringdown) + 17'd2;
  assign long_interval = readout ? (24'(job.desc.shot_period) >= 24'(free_margin)) :
      (instr[WAIT_COUNT_LSB+:32] >= 32'(free_margin));

  // EXECUTE
  logic                     issue_play;
  logic                     issue_acquire;
  logic                     issue_trigger;
  logic                     advance;  // next instruction or shot in the next cycle
  logic        [  ADDR_W:0] next_addr;
  logic                     go_count;
  logic        [      31:0] count_load;
  logic                     count_free;
  logic                     go_trigger;
  logic                     go_result;
  logic                     go_drain;
  logic                     push;
  logic                     pop;
  logic                     repeat_body;
  logic                     free_next;
  prog_error_t              cause;
  logic                     stop_commands;
  logic                     fetch;
  logic        [ADDR_W-1:0] fetch_addr;

  always_comb begin
    issue_play    = 1'b0;
    issue_acquire = 1'b0;
    issue_trigger = 1'b0;
    advance       = 1'b0;
    next_addr     = {1'b0, pc} + 1'b1;
    go_count      = 1'b0;
    count_free    = 1'b0;
    go_trigger    = 1'b0;
    go_result     = 1'b0;
    go_drain      = 1'b0;
    push          = 1'b0;
    pop           = 1'b0;
    repeat_body   = 1'b0;
    free_next     = 1'b0;
    cause         = '0;

    case (state)
      STATE_RUN: begin
        if (readout) begin
          if (shots_left == '0) begin
            go_drain = 1'b1;
          end else begin
            issue_play    = 1'b1;
            issue_acquire = 1'b1;
            if (job.desc.shot_period == 24'd1) begin
              advance = 1'b1;
            end else begin
              go_count   = 1'b1;
              count_free = job.desc.free_gaps;
            end
          end
        end else begin
          case (opcode)
            OP_PLAY, OP_ACQUIRE: begin
              if (length_bad) begin
                cause.illegal = 1'b1;
              end else begin
                issue_play    = (opcode == OP_PLAY);
                issue_acquire = (opcode == OP_ACQUIRE);
                advance       = 1'b1;
              end
            end
            OP_WAIT: begin
              next_addr = {1'b0, pc} + 1'b1;
              case (wait_mode)
                WAIT_CYCLES: begin
                  if (wait_short) begin
                    advance = 1'b1;
                  end else begin
                    go_count   = 1'b1;
                    count_free = instr[WAIT_FREE_BIT];
                  end
                end
                WAIT_TRIGGER: begin
                  if (!trigger_edge) begin
                    go_trigger = 1'b1;
                    free_next  = instr[WAIT_FREE_BIT];
                  end else if (instr[WAIT_FREE_BIT] && (ringdown != '0)) begin
                    go_count = 1'b1;
                  end else begin
                    advance = 1'b1;
                  end
                end
                WAIT_RESULT: begin
                  if (result_ready) begin
                    advance = 1'b1;
                  end else begin
                    go_result = 1'b1;
                  end
                end
                default: begin
                  cause.illegal = 1'b1;
                end
              endcase
            end
            OP_BRANCH: begin
              advance = 1'b1;
              if (branch_taken) begin
                next_addr = {1'b0, instr[TARGET_LSB+:ADDR_W]};
              end
            end
            OP_TRIGGER: begin
              issue_trigger = 1'b1;
              advance       = 1'b1;
            end
            OP_LOOP: begin
              if (depth == DEPTH_W'(STACK_DEPTH)) begin
                cause.stack_overflow = 1'b1;
              end else begin
                push    = 1'b1;
                advance = 1'b1;
              end
            end
            OP_NEXT: begin
              if (depth == '0) begin
                cause.stack_underflow = 1'b1;
              end else if (stack_count[top] > LOOP_COUNT_W'(1)) begin
                repeat_body = 1'b1;
                advance     = 1'b1;
                next_addr   = {1'b0, stack_addr[top]};
              end else begin
                pop     = 1'b1;
                advance = 1'b1;
              end
            end
            OP_END: begin
              go_drain = 1'b1;
            end
            default: begin
              cause.illegal = 1'b1;
            end
          endcase
        end
      end

      STATE_COUNT: begin
        next_addr = resume;
        if (wait_count == COUNT_LAST) begin
          advance = 1'b1;
        end else begin
          free_next = wait_free && (wait_count > 32'(free_margin));
        end
      end

      STATE_TRIGGER: begin
        next_addr = resume;
        if (!trigger_edge) begin
          free_next = wait_free;
        end else if (wait_free && (ringdown != '0)) begin
          go_count = 1'b1;
        end else begin
          advance = 1'b1;
        end
      end

      STATE_RESULT: begin
        next_addr = resume;
        if (result_ready) begin
          advance = 1'b1;
        end
      end

      default: begin
      end
    endcase

    // A shot loop has no addresses, so only a program can run off its end.
    if (advance && !readout && next_addr[ADDR_W]) begin
      cause.pc_overrun = 1'b1;
    end

    if (go_count && (state == STATE_RUN)) begin
      free_next = count_free && long_interval;
    end

    if ((state != STATE_IDLE) && cmd.overlap) begin
      cause.overlap = 1'b1;
    end
  end

  assign stop_commands = job.halt || cmd.overlap;

  // COUNT LOAD
  // The counter loads in every cycle that runs an instruction or a shot,
  // whatever it is, because only a counted interval reads it. Its input then
  // hangs on two bits of the instruction rather than on the decode that
  // follows the RAM output.
  logic load_count;

  assign load_count = (state == STATE_RUN) || ((state == STATE_TRIGGER) && go_count);

  always_comb begin
    if (readout) begin
      count_load = 32'(job.desc.shot_period);
    end else if ((state != STATE_RUN) || (wait_mode == WAIT_TRIGGER)) begin
      count_load = 32'(ringdown) + 32'd1;
    end else begin
      count_load = instr[WAIT_COUNT_LSB+:32];
    end
  end

  // FETCH
  logic start_run;
  logic start_fetch;

  assign start_run = job.start && !start_refused && (job.cfg.ringdown == '0);
  assign start_fetch = start_run && (job.desc.kind == JOB_SEQUENCE);
  // A program reads the RAM in every cycle in which it runs. The read takes the
  // next address whether or not the instruction moves on, so the RAM's
  // enable does not wait for the decode. Only a wait or an end leaves RUN
  // without moving on, and neither reads the RAM output again before the
  // read at its end.
  assign fetch = !job.halt && (start_fetch || (!readout && ((state == STATE_RUN) ||
      ((state != STATE_IDLE) && advance))));
  assign fetch_addr = start_fetch ? job.desc.program_start : next_addr[ADDR_W-1:0];

  lr_fb_program u_program (
      .clk           (clk),
      .rst_n         (rst_n),
      .host_mem_wr   (host_mem_wr),
      .host_mem_sel  (host_mem_sel),
      .host_mem_addr (host_mem_addr),
      .host_mem_wdata(host_mem_wdata),
      .fetch         (fetch),
      .fetch_addr    (fetch_addr),
      .instr         (instr)
  );

  // STATE
  logic drained;

  assign drained = !play_pending && !cmd.play_active && !acq_pending && cmd.records_idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= STATE_IDLE;
      readout       <= 1'b0;
      pc            <= '0;
      resume        <= '0;
      wait_count    <= '0;
      wait_free     <= 1'b0;
      free_now      <= 1'b0;
      shots_left    <= '0;
      desc_error    <= 1'b0;
      finished      <= 1'b0;
      program_error <= 1'b0;
      error_cause   <= '0;
    end else begin
      desc_error    <= 1'b0;
      finished      <= 1'b0;
      program_error <= 1'b0;
      free_now      <= 1'b0;

      if (job.start) begin
        readout    <= (job.desc.kind == JOB_READOUT);
        shots_left <= job.desc.shots;
        pc         <= job.desc.program_start;
        resume     <= {1'b0, job.desc.program_start};
        wait_free  <= 1'b0;
        if (start_refused) begin
          desc_error <= 1'b1;
          state      <= STATE_IDLE;
        end else if (job.cfg.ringdown == '0) begin
          state <= STATE_RUN;
        end else begin
          wait_count <= 32'(job.cfg.ringdown) + 32'd1;
          state      <= STATE_COUNT;
        end
      end else if (job.halt) begin
        state <= STATE_IDLE;
      end else begin
        // A program error only ends the job, so the other registers update
        // as usual and need not wait for the cause.
        free_now <= free_next && (cause == '0);
        // The address registers load in every running cycle too, since a
        // wait, an end or an error leaves them unread until they load again.
        if (advance || (state == STATE_RUN)) begin
          pc <= next_addr[ADDR_W-1:0];
        end
        if (advance) begin
          state <= STATE_RUN;
        end
        if (load_count) begin
          wait_count <= count_load;
        end
        if (go_count) begin
          state <= STATE_COUNT;
        end
        if (go_count && (state == STATE_RUN)) begin
          wait_free <= count_free;
        end
        if (state == STATE_RUN) begin
          resume <= {1'b0, pc} + 1'b1;
        end
        if (go_trigger) begin
          wait_free <= free_next;
          state     <= STATE_TRIGGER;
        end
        if (go_result) begin
          state <= STATE_RESULT;
        end
        // The count steps down in two halves, so the borrow never ripples
        // through all 32 bits in one cycle.
        if ((state == STATE_COUNT) && (wait_count != COUNT_LAST)) begin
          wait_count[WAIT_HALF_W-1:0] <= wait_count[WAIT_HALF_W-1:0] - 1'b1;
          if (wait_count[WAIT_HALF_W-1:0] == '0) begin
            wait_count[31:WAIT_HALF_W] <= wait_count[31:WAIT_HALF_W] - 1'b1;
          end
        end
        if (go_drain) begin
          state <= STATE_DRAIN;
        end
        if ((state == STATE_DRAIN) && drained) begin
          finished <= 1'b1;
          state    <= STATE_IDLE;
        end
        if (readout && issue_play) begin
          shots_left <= shots_left - 1'b1;
        end
        if (cause != '0) begin
          program_error <= 1'b1;
          error_cause   <= cause;
          state         <= STATE_IDLE;
        end
      end
    end
  end

  // LOOP STACK UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stack_addr  <= '0;
      stack_count <= '0;
      depth       <= '0;
    end else if (job.start) begin
      depth <= '0;
    end else if (!job.halt) begin
      if (push) begin
        stack_addr[depth[STACK_INDEX_W-1:0]]  <= ADDR_W'(pc + 1'b1);
        stack_count[depth[STACK_INDEX_W-1:0]] <= loop_count;
        depth                                 <= depth + 1'b1;
      end
      if (repeat_body) begin
        stack_count[top] <= stack_count[top] - 1'b1;
      end
      if (pop) begin
        depth <= depth - 1'b1;
      end
    end
  end

  // OUTSTANDING COMMANDS AND RESULTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      play_pending <= 1'b0;
      acq_pending  <= 1'b0;
      result_mask  <= '0;
      trigger_prev <= 1'b0;
    end else begin
      trigger_prev <= trigger_seen;
      if (job.start || job.halt) begin
        play_pending <= 1'b0;
        acq_pending  <= 1'b0;
      end else begin
        if (issue_play && !stop_commands) begin
          play_pending <= 1'b1;
        end else if (cmd.play_active) begin
          play_pending <= 1'b0;
        end
        if (issue_acquire && !stop_commands) begin
          acq_pending <= 1'b1;
        end else if (cmd.result_valid) begin
          acq_pending <= 1'b0;
        end
      end
      if (job.start) begin
        result_mask <= '0;
      end else if (cmd.result_valid) begin
        result_mask <= cmd.result_mask;
      end
    end
  end

  // COMMANDS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd.play        <= 1'b0;
      cmd.play_slots  <= '0;
      cmd.play_row    <= '0;
      cmd.play_length <= '0;
      cmd.acquire     <= 1'b0;
      cmd.acq_slots   <= '0;
      cmd.acq_row     <= '0;
      cmd.acq_delay   <= '0;
      cmd.acq_length  <= '0;
      cmd.acq_record  <= 1'b0;
    end else begin
      cmd.play    <= issue_play && !stop_commands;
      cmd.acquire <= issue_acquire && !stop_commands;
      if (issue_play) begin
        if (readout) begin
          cmd.play_slots  <= slots_allowed;
          cmd.play_row    <= job.desc.play_row;
          cmd.play_length <= job.desc.play_length;
        end else begin
          cmd.play_slots  <= instr_slots;
          cmd.play_row    <= instr[ROW_LSB+:ENV_ADDR_W];
          cmd.play_length <= instr_length;
        end
      end
      if (issue_acquire) begin
        if (readout) begin
          cmd.acq_slots  <= slots_allowed;
          cmd.acq_row    <= job.desc.acq_row;
          cmd.acq_delay  <= job.desc.acq_delay;
          cmd.acq_length <= job.desc.acq_length;
          cmd.acq_record <= 1'b1;
        end else begin
          cmd.acq_slots  <= instr_slots;
          cmd.acq_row    <= instr[ROW_LSB+:ENV_ADDR_W];
          cmd.acq_delay  <= instr[DELAY_LSB+:ACQ_DELAY_W];
          cmd.acq_length <= instr_length;
          cmd.acq_record <= instr[RECORD_BIT];
        end
      end
    end
  end

  // TRIGGER OUTPUT
  // A pulse that has started runs to its full width, even past a halt.
  logic [TRIGGER_W-1:0] trigger_left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trigger_out  <= 1'b0;
      trigger_left <= '0;
    end else if (issue_trigger && !stop_commands) begin
      trigger_out  <= 1'b1;
      trigger_left <= trigger_width - 1'b1;
    end else if (trigger_left != '0) begin
      trigger_left <= trigger_left - 1'b1;
    end else begin
      trigger_out <= 1'b0;
    end
  end

  // QUIET
  assign quiet = !job.active ||
      (free_now && !play_pending && !cmd.play_active && !acq_pending && (busy == '0));

  // UNUSED
  logic unused_fields;
  assign unused_fields = ^{cmd.acq_active, instr, job.desc, job.cfg};

endmodule
