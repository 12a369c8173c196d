// Floating-point sequencer that runs the fit's once-per-window arithmetic from a fixed program.
module lr_fit_seq
  import lr_pkg::*;
  import lr_fit_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               clear,                  // drop the window
    input  logic                               start,                  // run the segment at start_pc
    input  logic        [            PC_W-1:0] start_pc,
    output logic                               done,                   // one cycle, the segment has ended
    input  logic        [         FIXED_W-1:0] sources  [2 ** REG_W],  // signed, by fit_source_e
    input  logic signed [       FLT_EXP_W-1:0] scale_exp,              // q of OP_LOADQ
    input  logic        [         ANGLE_W-1:0] theta_ref,
    // vectoring CORDIC of the angle pass
    output logic                               borrow,
    output logic        [        VECTOR_W-1:0] borrow_x,
    output logic        [        VECTOR_W-1:0] borrow_y,
    input  logic        [        RADIUS_W-1:0] vector_magnitude,
    input  logic        [         ANGLE_W-1:0] vector_angle,
    // results
    output logic        [         STORE_W-1:0] fixed    [FIXED_REGS],
    output logic        [           FLAGS-1:0] flags,
    output logic        [         ANGLE_W-1:0] theta_res
);

  localparam int unsigned REGS = 2 ** REG_W;
  localparam int unsigned FAST = 4;  // cycles from issue to the register write
  localparam int unsigned SLOW = 9;  // the reciprocal's
  localparam int unsigned VECTOR_WAIT = VECTOR_ITERATIONS + 4;  // with the alignment cycle
  localparam int unsigned ROTATE_WAIT = 16;
  localparam int unsigned VECTOR_DROP = FLT_MANT_W - VECTOR_W;
  localparam logic signed [VECTOR_W-1:0] VECTOR_MAX = {1'b0, {(VECTOR_W - 1) {1'b1}}};

  typedef enum logic [1:0] {
    TO_FLOAT,
    TO_FIXED,
    TO_FLAG
  } target_e;

  typedef enum logic [1:0] {
    UNIT_MUL,
    UNIT_ADD,
    UNIT_LOAD,
    UNIT_SQRT
  } unit_e;

  typedef struct packed {
    logic             valid;
    target_e          target;
    unit_e            unit;
    logic [REG_W-1:0] dst;
  } ticket_t;

  typedef enum logic [2:0] {
    S_IDLE,
    S_RUN,
    S_VECTOR,
    S_ROTATE
  } state_e;

  localparam ticket_t NO_TICKET = '{valid: 1'b0, target: TO_FLOAT, unit: UNIT_MUL, dst: '0};
  localparam fit_instr_t RESET_INSTR = program_step(SEQ_PC_W'(0));

  state_e                     state;
  logic       [     PC_W-1:0] pc;
  logic       [          4:0] wait_count;
  fit_float_t                 register_file[REGS];
  logic       [     REGS-1:0] pending;
  logic       [FIXED_REGS-1:0] fixed_pending;
  logic       [       SLOW:1] reserved;  // a register write at the edge that many cycles ahead
  ticket_t                    fast_ticket  [1:FAST-1];
  ticket_t                    slow_ticket  [1:SLOW-1];

  // DECODE
  // The operation at pc is held in a register, loaded from the program at
  // pc + 1 as pc moves on, so that the program's decode stays out of the
  // operand reads.
  fit_instr_t current;  // the operation at pc
  fit_instr_t following;
  fit_instr_t first;
  logic       advance;
  fit_float_t operand_a;
  fit_float_t operand_b;
  logic       reads_a;
  logic       reads_b;
  logic       writes_float;
  logic       is_slow;
  logic       blocking;
  logic       sources_ready;
  logic       drained;
  logic       issue;
  logic       run_blocking;

  assign following = program_step(pc + SEQ_PC_W'(1));
  assign first     = program_step(start_pc);
  assign operand_a = register_file[current.a];
  assign operand_b = register_file[current.b];

  always_comb begin
    reads_a      = 1'b0;
    reads_b      = 1'b0;
    writes_float = 1'b0;
    is_slow      = 1'b0;
    blocking     = 1'b0;
    case (current.op)
      OP_MUL, OP_ADD, OP_SUB: begin
        reads_a      = 1'b1;
        reads_b      = 1'b1;
        writes_float = 1'b1;
      end
      OP_LE: begin
        reads_a = 1'b1;
        reads_b = 1'b1;
      end
      OP_LOAD, OP_LOADQ: writes_float = 1'b1;
      OP_STORE: reads_a = 1'b1;
      OP_RECIP: begin
        reads_a      = 1'b1;
        writes_float = 1'b1;
        is_slow      = 1'b1;
      end
      OP_SQRT0: begin
        reads_a      = 1'b1;
        writes_float = 1'b1;
      end
      default: blocking = 1'b1;
    endcase
  end

  assign drained = (pending == '0) && (fixed_pending == '0) && (reserved == '0)
      && !fast_ticket[1].valid && !fast_ticket[2].valid && !fast_ticket[3].valid;

  always_comb begin
    sources_ready = !(reads_a && pending[current.a]) && !(reads_b && pending[current.b]);
    if ((current.op == OP_LOAD || current.op == OP_LOADQ)
        && ((current.a == REG_W'(SRC_MEAN_X) && fixed_pending[G_MEAN_X])
        || (current.a == REG_W'(SRC_MEAN_Y) && fixed_pending[G_MEAN_Y]))) begin
      sources_ready = 1'b0;
    end
  end

  assign issue = (state == S_RUN) && !blocking && sources_ready
      && !(writes_float && pending[current.dst])
      && !(writes_float && reserved[is_slow ? SLOW : FAST]);
  assign run_blocking = (state == S_RUN) && blocking && drained;
  assign advance = ((state == S_RUN) && issue)
      || ((state == S_VECTOR || state == S_ROTATE) && wait_count == '0);

  // UNITS
  fit_float_t                       product;
  fit_float_t                       sum;
  logic                             not_above;
  fit_float_t                       loaded;
  fit_float_t                       root_guess;
  fit_float_t                       reciprocal;
  logic       [        STORE_W-1:0] stored;
  logic       [        FIXED_W-1:0] load_value;
  logic signed [     FLT_EXP_W-1:0] load_exp;

  lr_fit_fmul u_mul (
      .clk    (clk),
      .load   (issue && current.op == OP_MUL),
      .a      (operand_a),
      .b      (operand_b),
      .product(product)
  );

  lr_fit_fadd u_add (
      .clk      (clk),
      .load     (issue && (current.op == OP_ADD || current.op == OP_SUB || current.op == OP_LE)),
      .subtract (current.op != OP_ADD),
      .a        (operand_a),
      .b        (operand_b),
      .sum      (sum),
      .not_above(not_above)
  );

  always_comb begin
    load_value = sources[current.a];
    if (current.a == REG_W'(SRC_MEAN_X)) begin
      load_value = FIXED_W'($signed(fixed[G_MEAN_X]));
    end else if (current.a == REG_W'(SRC_MEAN_Y)) begin
      load_value = FIXED_W'($signed(fixed[G_MEAN_Y]));
    end
    load_exp = FLT_EXP_W'(current.imm);
    if (current.op == OP_LOADQ) begin
      load_exp = load_exp + scale_exp;
    end
  end

  lr_fit_fload u_load (
      .clk   (clk),
      .load  (issue && (current.op == OP_LOAD || current.op == OP_LOADQ)),
      .value (load_value),
      .exp   (load_exp),
      .result(loaded)
  );

  lr_fit_fsqrt0 u_sqrt0 (
      .clk   (clk),
      .load  (issue && current.op == OP_SQRT0),
      .a     (operand_a),
      .result(root_guess)
  );

  lr_fit_fstore u_store (
      .clk   (clk),
      .load  (issue && current.op == OP_STORE),
      .a     (operand_a),
      .scale (current.imm),
      .result(stored)
  );

  lr_fit_frecip u_recip (
      .clk   (clk),
      .load  (issue && current.op == OP_RECIP),
      .a     (operand_a),
      .result(reciprocal)
  );

  // TICKETS
  // A ticket follows each operation to its write. The reciprocal's slot is
  // reserved at issue, so that no fast operation writes in the same cycle.
  ticket_t issued;

  always_comb begin
    issued.valid  = issue && !is_slow;
    issued.target = TO_FLOAT;
    issued.unit   = UNIT_ADD;
    issued.dst    = current.dst;
    case (current.op)
      OP_MUL: issued.unit = UNIT_MUL;
      OP_LOAD, OP_LOADQ: issued.unit = UNIT_LOAD;
      OP_SQRT0: issued.unit = UNIT_SQRT;
      OP_STORE: issued.target = TO_FIXED;
      OP_LE: issued.target = TO_FLAG;
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fast_ticket <= '{default: NO_TICKET};
      slow_ticket <= '{default: NO_TICKET};
      reserved    <= '0;
    end else begin
      fast_ticket[1] <= issued;
      fast_ticket[2] <= fast_ticket[1];
      fast_ticket[3] <= fast_ticket[2];
      slow_ticket[1] <= '{valid: issue && is_slow, target: TO_FLOAT, unit: UNIT_MUL, dst: current.dst};
      for (int stage = 2; stage < SLOW; stage++) begin
        slow_ticket[stage] <= slow_ticket[stage-1];
      end
      reserved <= reserved >> 1;
      if (issue && writes_float) begin
        reserved[(is_slow ? SLOW : FAST)-1] <= 1'b1;
      end
    end
  end

  // REGISTER WRITES
  fit_float_t fast_result;

  always_comb begin
    case (fast_ticket[FAST-1].unit)
      UNIT_MUL:  fast_result = product;
      UNIT_LOAD: fast_result = loaded;
      UNIT_SQRT: fast_result = root_guess;
      default:   fast_result = sum;
    endcase
  end

  fit_float_t vector_float;
  fit_float_t rotated_float[2];

  always_ff @(posedge clk) begin
    if (fast_ticket[FAST-1].valid && fast_ticket[FAST-1].target == TO_FLOAT) begin
      register_file[fast_ticket[FAST-1].dst] <= fast_result;
    end
    if (slow_ticket[SLOW-1].valid) begin
      register_file[slow_ticket[SLOW-1].dst] <= reciprocal;
    end
    if (state == S_VECTOR && wait_count == '0) begin
      register_file[current.dst] <= vector_float;
    end
    if (state == S_ROTATE && wait_count == '0) begin
      register_file[current.dst]           <= rotated_float[0];
      register_file[current.dst+REG_W'(1)] <= rotated_float[1];
    end
  end

  always_ff @(posedge clk) begin
    if (fast_ticket[FAST-1].valid && fast_ticket[FAST-1].target == TO_FIXED) begin
      fixed[fast_ticket[FAST-1].dst[3:0]] <= stored;
    end
    if (state == S_VECTOR && wait_count == '0) begin
      fixed[current.imm[3:0]] <= STORE_W'(vector_angle);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      flags <= '0;
    end else if (fast_ticket[FAST-1].valid && fast_ticket[FAST-1].target == TO_FLAG) begin
      flags[fast_ticket[FAST-1].dst[2:0]] <= not_above;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pending       <= '0;
      fixed_pending <= '0;
    end else begin
      if (fast_ticket[FAST-1].valid && fast_ticket[FAST-1].target == TO_FLOAT) begin
        pending[fast_ticket[FAST-1].dst] <= 1'b0;
      end
      if (fast_ticket[FAST-1].valid && fast_ticket[FAST-1].target == TO_FIXED) begin
        fixed_pending[fast_ticket[FAST-1].dst[3:0]] <= 1'b0;
      end
      if (slow_ticket[SLOW-1].valid) begin
        pending[slow_ticket[SLOW-1].dst] <= 1'b0;
      end
      if (issue && writes_float) begin
        pending[current.dst] <= 1'b1;
      end
      if (issue && current.op == OP_STORE) begin
        fixed_pending[current.dst[3:0]] <= 1'b1;
      end
    end
  end

  // VECTORING
  // The exponents are compared and the operands held in the cycle of the
  // operation, and the mantissas are aligned in the next, when borrow rises.
  // Both are aligned to the larger exponent and cut to the CORDIC's width,
  // and the magnitude comes back at that exponent.
  logic                         aligning;
  logic signed [FLT_EXP_W-1:0]  larger_exp;
  logic        [FLT_EXP_W-1:0]  shift_a;
  logic        [FLT_EXP_W-1:0]  shift_b;
  logic signed [FLT_MANT_W-1:0] vector_mant_a;
  logic signed [FLT_MANT_W-1:0] vector_mant_b;
  logic        [FLT_EXP_W-1:0]  vector_shift_a;
  logic        [FLT_EXP_W-1:0]  vector_shift_b;
  logic        [FLT_EXP_W-1:0]  vector_exp;

  function automatic logic signed [VECTOR_W-1:0] to_vector(logic signed [FLT_MANT_W-1:0] value);
    logic signed [VECTOR_W-1:0] cut;
    cut = VECTOR_W'(value >>> VECTOR_DROP);
    return (cut < -VECTOR_MAX) ? -VECTOR_MAX : cut;
  endfunction

  assign aligning   = (state == S_VECTOR) && (wait_count == 5'(VECTOR_WAIT));
  assign larger_exp = (operand_a.exp > operand_b.exp) ? operand_a.exp : operand_b.exp;
  assign shift_a    = larger_exp - operand_a.exp;
  assign shift_b    = larger_exp - operand_b.exp;

  always_ff @(posedge clk) begin
    if (run_blocking && current.op == OP_VECT) begin
      vector_mant_a  <= operand_a.mant;
      vector_mant_b  <= operand_b.mant;
      vector_shift_a <= (shift_a >= FLT_EXP_W'(FLT_MANT_W)) ? FLT_EXP_W'(FLT_MANT_W - 1) : shift_a;
      vector_shift_b <= (shift_b >= FLT_EXP_W'(FLT_MANT_W)) ? FLT_EXP_W'(FLT_MANT_W - 1) : shift_b;
      vector_exp     <= larger_exp + FLT_EXP_W'(VECTOR_DROP);
    end
    if (aligning) begin
      borrow_x <= to_vector(vector_mant_a >>> vector_shift_a);
      borrow_y <= to_vector(vector_mant_b >>> vector_shift_b);
    end
  end

  // The magnitude is ready in the cycle before its write, and is converted
  // there.
  always_ff @(posedge clk) begin
    if (state == S_VECTOR && wait_count == 5'd1) begin
      vector_float <= to_float(FIXED_W'(vector_magnitude), vector_exp);
    end
  end

  // ROTATION
  // The resonance angle turns the unit vector 2^22 + j0. The rotator's last
  // sum is registered, its leading sign bits are counted in the next cycle
  // and it is shifted in the one after, all inside the wait.
  logic        [ROTATE_OUT_W-1:0] rotated_i;
  logic        [ROTATE_OUT_W-1:0] rotated_q;
  logic signed [ROTATE_OUT_W-1:0] rotated_held  [2];  // cosine, sine
  logic signed [ROTATE_OUT_W-1:0] rotated_late  [2];
  logic        [             5:0] rotated_run   [2];
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [     FIXED_W-1:0] rotated_shift [2];  // only the top half is the mantissa
  /* verilator lint_on UNUSEDSIGNAL */

  assign theta_res = theta_ref - (fixed[G_ATAN_E][ANGLE_W-1:0] << 1);

  lr_norm_rotate #(
      .IN_W (ROTATE_IN_W),
      .GUARD(4)
  ) u_rotate (
      .clk  (clk),
      .in_i (ROTATE_IN_W'(1) << ROTATE_UNIT_LOG2),
      .in_q ('0),
      .angle(theta_res),
      .out_i(rotated_i),
      .out_q(rotated_q)
  );

  always_comb begin
    for (int part = 0; part < 2; part++) begin
      rotated_shift[part] = FIXED_W'(rotated_late[part]) << rotated_run[part];
    end
  end

  always_ff @(posedge clk) begin
    if (state == S_ROTATE) begin
      rotated_held[0] <= rotated_i;
      rotated_held[1] <= rotated_q;
      for (int part = 0; part < 2; part++) begin
        rotated_late[part] <= rotated_held[part];
        rotated_run[part]  <= sign_run(FIXED_W'(rotated_held[part]));
        if (rotated_late[part] == '0) begin
          rotated_float[part] <= FLT_ZERO;
        end else begin
          rotated_float[part] <= '{
              mant: rotated_shift[part][FIXED_W-1-:FLT_MANT_W],
              exp: FLT_EXP_W'(FIXED_W - FLT_MANT_W) - FLT_EXP_W'(rotated_run[part])
          };
        end
      end
    end
  end

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state      <= S_IDLE;
      pc         <= '0;
      current    <= RESET_INSTR;
      wait_count <= '0;
      borrow     <= 1'b0;
      done       <= 1'b0;
    end else begin
      done <= 1'b0;
      if (advance) begin
        current <= following;
      end
      case (state)
        S_IDLE: begin
          if (start) begin
            state   <= S_RUN;
            pc      <= start_pc;
            current <= first;
          end
        end
        S_RUN: begin
          if (issue) begin
            pc <= pc + SEQ_PC_W'(1);
          end else if (run_blocking) begin
            case (current.op)
              OP_VECT: begin
                state      <= S_VECTOR;
                wait_count <= 5'(VECTOR_WAIT);
              end
              OP_ROT: begin
                state      <= S_ROTATE;
                wait_count <= 5'(ROTATE_WAIT);
              end
              default: begin
                state <= S_IDLE;
                done  <= 1'b1;
              end
            endcase
          end
        end
        default: begin
          if (aligning) begin
            borrow <= 1'b1;
          end
          if (wait_count == '0) begin
            state  <= S_RUN;
            borrow <= 1'b0;
            pc     <= pc + SEQ_PC_W'(1);
          end else begin
            wait_count <= wait_count - 5'd1;
          end
        end
      endcase
    end
  end

endmodule
