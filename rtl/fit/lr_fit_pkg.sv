// Number format, operations and program of the circle fit's sequencer.
package lr_fit_pkg;
  import lr_pkg::*;

  // FLOATING POINT
  // A value is mant * 2^exp with a two's complement mantissa whose two top
  // bits differ, or zero, which carries FLT_EXP_ZERO so that it never wins
  // an alignment.
  localparam int unsigned FLT_MANT_W = 32;
  localparam int unsigned FLT_EXP_W = 12;
  localparam logic signed [FLT_EXP_W-1:0] FLT_EXP_ZERO = -12'sd2048;

  typedef struct packed {
    logic signed [FLT_MANT_W-1:0] mant;
    logic signed [FLT_EXP_W-1:0]  exp;
  } fit_float_t;

  localparam fit_float_t FLT_ZERO = '{mant: '0, exp: FLT_EXP_ZERO};

  // Leading bits equal to the sign, not counting the sign itself. The first
  // byte with a bit unlike the sign is found before the bit within it, which
  // keeps the count shallow. A stop bit below bit 0 ends the count at 63.
  function automatic logic [5:0] sign_run(logic [63:0] value);
    logic [63:0] differs;
    logic [ 5:0] run;
    logic        done;
    differs = {value[62:0] ^ {63{value[63]}}, 1'b1};
    run     = '0;
    done    = 1'b0;
    for (int group = 7; group >= 0; group--) begin
      if (!done && differs[group*8+:8] != '0) begin
        done = 1'b1;
        run[5:3] = 3'(7 - group);
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          if (differs[group*8+bit_index]) begin
            run[2:0] = 3'(7 - bit_index);
          end
        end
      end
    end
    return run;
  endfunction

  // value * 2^exp, normalized in one step for the slow operations
  function automatic fit_float_t to_float(logic [63:0] value, logic signed [FLT_EXP_W-1:0] exp);
    logic [ 5:0] run;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [63:0] shifted;  // only the top half is the mantissa
    /* verilator lint_on UNUSEDSIGNAL */
    fit_float_t  result;
    run     = sign_run(value);
    shifted = value << run;
    result  = '{mant: shifted[63:32], exp: exp + FLT_EXP_W'(32) - FLT_EXP_W'(run)};
    return (value == '0) ? FLT_ZERO : result;
  endfunction

  // Fixed-point operand and result width of the conversions
  localparam int unsigned FIXED_W = 64;
  localparam int unsigned STORE_W = 48;

  // PASS FORMATS
  localparam int unsigned MEAN_FRAC_W = 8;  // fraction bits of the mean and centre below a coordinate unit
  localparam int unsigned CENTRED_W = FIT_COORD_W + MEAN_FRAC_W + 2;
  localparam int unsigned SPAN_W = 22;  // the span of the window, shifted, stays below 2^SPAN_W
  localparam int unsigned MOMENT_W = 24;  // centred coordinate of the moment pass
  localparam int unsigned SQUARE_W = 2 * MOMENT_W;
  localparam int unsigned WEIGHT_DROP = 20;  // low bits of u^2 + v^2 left out of the third moments
  localparam int unsigned KEPT_W = SQUARE_W - WEIGHT_DROP;
  localparam int unsigned CUBE_W = MOMENT_W + KEPT_W;
  localparam int unsigned COUNT_BITS = 10;  // log2 of the largest window
  localparam int unsigned MEAN_ACC_W = FIT_COORD_W + COUNT_BITS + 1;
  localparam int unsigned SQUARE_ACC_W = SQUARE_W + COUNT_BITS;
  localparam int unsigned CUBE_ACC_W = CUBE_W + COUNT_BITS;
  localparam int unsigned VECTOR_W = 25;  // signed CORDIC input, held within +-(2^(VECTOR_W-1) - 1)
  localparam int unsigned VECTOR_ITERATIONS = 20;
  localparam int unsigned VECTOR_GUARD = 3;
  localparam int unsigned RADIUS_W = VECTOR_W + 1;  // gain-scaled magnitude
  localparam int unsigned RADIUS_ACC_W = RADIUS_W + COUNT_BITS + 1;  // signed
  localparam int unsigned RADIUS_SQ_ACC_W = 2 * RADIUS_W + COUNT_BITS;
  localparam int unsigned ANGLE_W = 32;  // turns times 2^32
  localparam int unsigned CROSS_W = ANGLE_W + 1;
  localparam int unsigned LEVELS = 3;  // +pi/2, 0 and -pi/2

  // CORDIC gains of the 20-stage vectoring and the 14-stage rotation, as
  // round(2^32 / gain)
  localparam logic [FIXED_W-1:0] VECTOR_GAIN_INV = 64'd2608131496;
  localparam logic [FIXED_W-1:0] ROTATE_GAIN_INV = 64'd2608131503;
  localparam int unsigned ROTATE_IN_W = 24;
  localparam int unsigned ROTATE_OUT_W = ROTATE_IN_W + 2;
  localparam int unsigned ROTATE_UNIT_LOG2 = 22;  // the rotated vector is 2^22 + j0

  // OPERATIONS
  typedef enum logic [3:0] {
    OP_END   = 4'd0,   // end of a program segment
    OP_MUL   = 4'd1,   // f[dst] = f[a] * f[b]
    OP_ADD   = 4'd2,   // f[dst] = f[a] + f[b]
    OP_SUB   = 4'd3,   // f[dst] = f[a] - f[b]
    OP_LE    = 4'd4,   // flag[dst] = f[a] - f[b] <= 0
    OP_LOAD  = 4'd5,   // f[dst] = source[a] * 2^imm
    OP_LOADQ = 4'd6,   // f[dst] = source[a] * 2^(imm + q)
    OP_STORE = 4'd7,   // g[dst] = round(f[a] * 2^imm), saturated
    OP_RECIP = 4'd8,   // f[dst] = 1 / f[a], zero for zero
    OP_SQRT0 = 4'd9,   // f[dst] = first guess of sqrt(f[a]), zero unless positive
    OP_VECT  = 4'd10,  // f[dst] = gain * |f[a] + j f[b]|, g[imm] = its angle
    OP_ROT   = 4'd11   // f[dst], f[dst + 1] = gain * 2^22 * (cos, sin) of the resonance angle
  } fit_op_e;

  localparam int unsigned REG_W = 5;
  localparam int unsigned IMM_W = 8;

  typedef struct packed {
    fit_op_e                  op;
    logic [REG_W-1:0]         dst;
    logic [REG_W-1:0]         a;
    logic [REG_W-1:0]         b;
    logic signed [IMM_W-1:0]  imm;
  } fit_instr_t;

  // LOAD SOURCES
  localparam int unsigned SRC_RADIUS_REF = 0;  // radius of the first entry, gain-scaled
  localparam int unsigned SRC_ONE = 1;
  localparam int unsigned SRC_COUNT = 2;  // N
  localparam int unsigned SRC_SUM_X = 3;
  localparam int unsigned SRC_SUM_Y = 4;
  localparam int unsigned SRC_MEAN_X = 5;  // rounded mean, MEAN_FRAC_W fraction bits
  localparam int unsigned SRC_MEAN_Y = 6;
  localparam int unsigned SRC_SUU = 7;
  localparam int unsigned SRC_SVV = 8;
  localparam int unsigned SRC_SUV = 9;
  localparam int unsigned SRC_SUW = 10;
  localparam int unsigned SRC_SVW = 11;
  localparam int unsigned SRC_SUM_R = 12;  // radii less the first entry's
  localparam int unsigned SRC_SUM_R2 = 13;
  localparam int unsigned SRC_CROSS_NUM = 14;  // three levels from here
  localparam int unsigned SRC_CROSS_DEN = 17;
  localparam int unsigned SRC_CROSS_T = 20;
  localparam int unsigned SRC_FIRST = 23;  // F_0, signed
  localparam int unsigned SRC_STEP = 24;  // step, signed
  localparam int unsigned SRC_STEP_ABS = 25;
  localparam int unsigned SRC_LO = 26;  // LO_FREQ[30:0]
  localparam int unsigned SRC_SIDEBAND = 27;  // +1 or -1
  localparam int unsigned SRC_K_BASE = 28;  // 0, or N - 1 for a reversed window
  localparam int unsigned SRC_K_SIGN = 29;  // +1, or -1 for a reversed window
  localparam int unsigned SRC_VECTOR_G = 30;  // 2^32 / vectoring gain
  localparam int unsigned SRC_ROTATE_G = 31;  // 2^32 / rotation gain

  // FIXED RESULTS
  localparam int unsigned FIXED_REGS = 16;
  localparam int unsigned G_MEAN_X = 0;
  localparam int unsigned G_MEAN_Y = 1;
  localparam int unsigned G_CENTRE_X = 2;  // MEAN_FRAC_W fraction bits
  localparam int unsigned G_CENTRE_Y = 3;
  localparam int unsigned G_K0 = 4;
  localparam int unsigned G_QL = 5;
  localparam int unsigned G_QC = 6;
  localparam int unsigned G_QI = 7;
  localparam int unsigned G_DIAMETER = 8;
  localparam int unsigned G_P_MAG = 9;
  localparam int unsigned G_RESIDUAL = 10;
  localparam int unsigned G_RADIUS = 11;
  localparam int unsigned G_RECORD_X = 12;  // centre at the record's scale
  localparam int unsigned G_RECORD_Y = 13;
  localparam int unsigned G_ATAN_E = 14;
  localparam int unsigned G_ARG_P = 15;

  // FLAGS
  localparam int unsigned FLAGS = 8;
  localparam int unsigned FL_DET_SMALL = 0;
  localparam int unsigned FL_RADIUS_SMALL = 1;
  localparam int unsigned FL_ORDER_LOW = 2;  // p_m not above p-
  localparam int unsigned FL_ORDER_HIGH = 3;  // p+ not above p_m
  localparam int unsigned FL_QI_DENOM = 4;  // 1 - d cos(phi) not positive

  // FLOATING REGISTERS
  localparam int unsigned R_ZERO = 0;
  localparam int unsigned R_ONE = 1;
  localparam int unsigned R_HALF = 2;
  localparam int unsigned R_INV_N = 3;
  localparam int unsigned R_CENTRE_X = 4;  // coordinate units
  localparam int unsigned R_CENTRE_Y = 5;
  localparam int unsigned R_VECTOR_G = 6;
  localparam int unsigned R_SCALE = 7;  // 2^q
  localparam int unsigned R_RADIUS = 8;  // coordinate units
  localparam int unsigned R_P_UPPER = 9;  // p-
  localparam int unsigned R_P_MID = 10;  // p_m
  localparam int unsigned R_P_LOWER = 11;  // p+
  localparam int unsigned R_A = 12;
  localparam int unsigned R_E = 13;
  localparam int unsigned R_W = 14;
  localparam int unsigned R_K0 = 15;
  localparam int unsigned R_QL = 16;
  localparam int unsigned R_COS = 17;
  localparam int unsigned R_SIN = 18;
  localparam int unsigned R_P_X = 19;
  localparam int unsigned R_P_Y = 20;
  localparam int unsigned R_P_MAG = 21;
  localparam int unsigned R_D = 22;
  localparam int unsigned R_SQRT = 23;
  localparam int unsigned T0 = 24;
  localparam int unsigned T1 = 25;
  localparam int unsigned T2 = 26;
  localparam int unsigned T3 = 27;
  localparam int unsigned T4 = 28;
  localparam int unsigned T5 = 29;
  localparam int unsigned T6 = 30;
  localparam int unsigned T7 = 31;

  // PROGRAM
  localparam int unsigned SEQ_PC_W = 8;
  localparam int RECORD_SHIFT = FIT_FRAC_W + 1;  // coordinate units below the record's 2^(E + 1)
  localparam logic [SEQ_PC_W-1:0] SEG_MEAN = SEQ_PC_W'(0);
  localparam logic [SEQ_PC_W-1:0] SEG_CENTRE = SEQ_PC_W'(17);
  localparam logic [SEQ_PC_W-1:0] SEG_CLOSE = SEQ_PC_W'(50);

  // Only the low bits of each field are taken.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fit_instr_t make_instr(fit_op_e op, int unsigned dst, int unsigned a,
                                            int unsigned b, int imm);
    return '{op: op, dst: REG_W'(dst), a: REG_W'(a), b: REG_W'(b), imm: IMM_W'(imm)};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Segments follow the mean pass, the moment pass and the angle pass. Each
  // one is ordered so that independent operations fill the wait of a
  // reciprocal, and it ends once its last result is written.
  function automatic fit_instr_t program_step(logic [SEQ_PC_W-1:0] pc);
    case (pc)
      SEQ_PC_W'(0): return make_instr(OP_LOAD, R_ONE, SRC_ONE, 0, 0);
      SEQ_PC_W'(1): return make_instr(OP_LOAD, R_HALF, SRC_ONE, 0, -1);
      SEQ_PC_W'(2): return make_instr(OP_LOAD, R_VECTOR_G, SRC_VECTOR_G, 0, -32);
      SEQ_PC_W'(3): return make_instr(OP_LOAD, T0, SRC_COUNT, 0, 0);
      SEQ_PC_W'(4): return make_instr(OP_SUB, R_ZERO, R_ONE, R_ONE, 0);
      SEQ_PC_W'(5): return make_instr(OP_RECIP, R_INV_N, T0, 0, 0);
      SEQ_PC_W'(6): return make_instr(OP_LOAD, T5, SRC_ONE, 0, 1);
      SEQ_PC_W'(7): return make_instr(OP_LOAD, T1, SRC_SUM_X, 0, 0);
      SEQ_PC_W'(8): return make_instr(OP_LOAD, T2, SRC_SUM_Y, 0, 0);
      SEQ_PC_W'(9): return make_instr(OP_MUL, T6, T0, R_INV_N, 0);
      SEQ_PC_W'(10): return make_instr(OP_SUB, T6, T5, T6, 0);
      SEQ_PC_W'(11): return make_instr(OP_MUL, R_INV_N, R_INV_N, T6, 0);
      SEQ_PC_W'(12): return make_instr(OP_MUL, T3, T1, R_INV_N, 0);
      SEQ_PC_W'(13): return make_instr(OP_MUL, T4, T2, R_INV_N, 0);
      SEQ_PC_W'(14): return make_instr(OP_STORE, G_MEAN_X, T3, 0, MEAN_FRAC_W);
      SEQ_PC_W'(15): return make_instr(OP_STORE, G_MEAN_Y, T4, 0, MEAN_FRAC_W);
      SEQ_PC_W'(16): return make_instr(OP_END, 0, 0, 0, 0);
      SEQ_PC_W'(17): return make_instr(OP_LOAD, T0, SRC_SUU, 0, 0);
      SEQ_PC_W'(18): return make_instr(OP_LOAD, T1, SRC_SVV, 0, 0);
      SEQ_PC_W'(19): return make_instr(OP_LOAD, T2, SRC_SUV, 0, 0);
      SEQ_PC_W'(20): return make_instr(OP_LOAD, T3, SRC_SUW, 0, WEIGHT_DROP);
      SEQ_PC_W'(21): return make_instr(OP_LOAD, T4, SRC_SVW, 0, WEIGHT_DROP);
      SEQ_PC_W'(22): return make_instr(OP_LOADQ, R_SCALE, SRC_ONE, 0, 0);
      SEQ_PC_W'(23): return make_instr(OP_MUL, T5, T0, T1, 0);
      SEQ_PC_W'(24): return make_instr(OP_MUL, T6, T2, T2, 0);
      SEQ_PC_W'(25): return make_instr(OP_ADD, T7, T0, T1, 0);
      SEQ_PC_W'(26): return make_instr(OP_LOAD, R_E, SRC_ONE, 0, -22);
      SEQ_PC_W'(27): return make_instr(OP_SUB, R_A, T5, T6, 0);
      SEQ_PC_W'(28): return make_instr(OP_MUL, T7, T7, T7, 0);
      SEQ_PC_W'(29): return make_instr(OP_MUL, T5, T1, T3, 0);
      SEQ_PC_W'(30): return make_instr(OP_MUL, T6, T2, T4, 0);
      SEQ_PC_W'(31): return make_instr(OP_RECIP, R_W, R_A, 0, 0);
      SEQ_PC_W'(32): return make_instr(OP_MUL, T7, T7, R_E, 0);
      SEQ_PC_W'(33): return make_instr(OP_MUL, R_E, T2, T3, 0);
      SEQ_PC_W'(34): return make_instr(OP_MUL, T2, T0, T4, 0);
      SEQ_PC_W'(35): return make_instr(OP_SUB, T5, T5, T6, 0);
      SEQ_PC_W'(36): return make_instr(OP_LE, FL_DET_SMALL, R_A, T7, 0);
      SEQ_PC_W'(37): return make_instr(OP_SUB, T7, T2, R_E, 0);
      SEQ_PC_W'(38): return make_instr(OP_LOAD, T0, SRC_MEAN_X, 0, -MEAN_FRAC_W);
      SEQ_PC_W'(39): return make_instr(OP_LOAD, T1, SRC_MEAN_Y, 0, -MEAN_FRAC_W);
      SEQ_PC_W'(40): return make_instr(OP_MUL, R_W, R_W, R_HALF, 0);
      SEQ_PC_W'(41): return make_instr(OP_MUL, T5, T5, R_SCALE, 0);
      SEQ_PC_W'(42): return make_instr(OP_MUL, T7, T7, R_SCALE, 0);
      SEQ_PC_W'(43): return make_instr(OP_MUL, T5, T5, R_W, 0);
      SEQ_PC_W'(44): return make_instr(OP_MUL, T7, T7, R_W, 0);
      SEQ_PC_W'(45): return make_instr(OP_ADD, R_CENTRE_X, T0, T5, 0);
      SEQ_PC_W'(46): return make_instr(OP_ADD, R_CENTRE_Y, T1, T7, 0);
      SEQ_PC_W'(47): return make_instr(OP_STORE, G_CENTRE_X, R_CENTRE_X, 0, MEAN_FRAC_W);
      SEQ_PC_W'(48): return make_instr(OP_STORE, G_CENTRE_Y, R_CENTRE_Y, 0, MEAN_FRAC_W);
      SEQ_PC_W'(49): return make_instr(OP_END, 0, 0, 0, 0);
      SEQ_PC_W'(50): return make_instr(OP_LOADQ, R_SCALE, SRC_ONE, 0, 0);
      SEQ_PC_W'(51): return make_instr(OP_LOAD, T0, SRC_SUM_R, 0, 0);
      SEQ_PC_W'(52): return make_instr(OP_LOAD, T1, SRC_SUM_R2, 0, 0);
      SEQ_PC_W'(53): return make_instr(OP_MUL, T2, R_VECTOR_G, R_VECTOR_G, 0);
      SEQ_PC_W'(54): return make_instr(OP_MUL, T0, T0, R_INV_N, 0);
      SEQ_PC_W'(55): return make_instr(OP_MUL, T1, T1, R_INV_N, 0);
      SEQ_PC_W'(56): return make_instr(OP_LOAD, T4, SRC_CROSS_NUM, 0, 0);
      SEQ_PC_W'(57): return make_instr(OP_LOAD, T5, SRC_CROSS_DEN, 0, 0);
      SEQ_PC_W'(58): return make_instr(OP_LOAD, T3, SRC_RADIUS_REF, 0, 0);
      SEQ_PC_W'(59): return make_instr(OP_MUL, T6, T0, T0, 0);
      SEQ_PC_W'(60): return make_instr(OP_RECIP, T5, T5, 0, 0);
      SEQ_PC_W'(61): return make_instr(OP_ADD, T0, T3, T0, 0);
      SEQ_PC_W'(62): return make_instr(OP_SUB, T1, T1, T6, 0);
      SEQ_PC_W'(63): return make_instr(OP_LOAD, T6, SRC_CROSS_NUM + 1, 0, 0);
      SEQ_PC_W'(64): return make_instr(OP_LOAD, T7, SRC_CROSS_DEN + 1, 0, 0);
      SEQ_PC_W'(65): return make_instr(OP_MUL, T0, T0, R_VECTOR_G, 0);
      SEQ_PC_W'(66): return make_instr(OP_MUL, T1, T1, T2, 0);
      SEQ_PC_W'(67): return make_instr(OP_RECIP, T7, T7, 0, 0);
      SEQ_PC_W'(68): return make_instr(OP_LOAD, R_P_LOWER, SRC_CROSS_NUM + 2, 0, 0);
      SEQ_PC_W'(69): return make_instr(OP_LOAD, R_A, SRC_CROSS_DEN + 2, 0, 0);
      SEQ_PC_W'(70): return make_instr(OP_MUL, R_RADIUS, T0, R_SCALE, 0);
      SEQ_PC_W'(71): return make_instr(OP_LOAD, T3, SRC_ONE, 0, 17);
      SEQ_PC_W'(72): return make_instr(OP_RECIP, R_A, R_A, 0, 0);
      SEQ_PC_W'(73): return make_instr(OP_MUL, T4, T4, T5, 0);
      SEQ_PC_W'(74): return make_instr(OP_SQRT0, R_SQRT, T1, 0, 0);
      SEQ_PC_W'(75): return make_instr(OP_LE, FL_RADIUS_SMALL, R_RADIUS, T3, 0);
      SEQ_PC_W'(76): return make_instr(OP_MUL, T6, T6, T7, 0);
      SEQ_PC_W'(77): return make_instr(OP_LOAD, T5, SRC_CROSS_T, 0, 0);
      SEQ_PC_W'(78): return make_instr(OP_LOAD, T7, SRC_CROSS_T + 1, 0, 0);
      SEQ_PC_W'(79): return make_instr(OP_MUL, R_P_LOWER, R_P_LOWER, R_A, 0);
      SEQ_PC_W'(80): return make_instr(OP_LOAD, T3, SRC_CROSS_T + 2, 0, 0);
      SEQ_PC_W'(81): return make_instr(OP_RECIP, T2, R_SQRT, 0, 0);
      SEQ_PC_W'(82): return make_instr(OP_ADD, R_P_UPPER, T5, T4, 0);
      SEQ_PC_W'(83): return make_instr(OP_ADD, R_P_MID, T7, T6, 0);
      SEQ_PC_W'(84): return make_instr(OP_ADD, R_P_LOWER, T3, R_P_LOWER, 0);
      SEQ_PC_W'(85): return make_instr(OP_STORE, G_RADIUS, R_RADIUS, 0, -RECORD_SHIFT);
      SEQ_PC_W'(86): return make_instr(OP_STORE, G_RECORD_X, R_CENTRE_X, 0, -RECORD_SHIFT);
      SEQ_PC_W'(87): return make_instr(OP_STORE, G_RECORD_Y, R_CENTRE_Y, 0, -RECORD_SHIFT);
      SEQ_PC_W'(88): return make_instr(OP_MUL, T2, T1, T2, 0);
      SEQ_PC_W'(89): return make_instr(OP_SUB, R_A, R_P_LOWER, R_P_UPPER, 0);
      SEQ_PC_W'(90): return make_instr(OP_ADD, T4, R_P_LOWER, R_P_UPPER, 0);
      SEQ_PC_W'(91): return make_instr(OP_ADD, T5, R_P_MID, R_P_MID, 0);
      SEQ_PC_W'(92): return make_instr(OP_LE, FL_ORDER_LOW, R_P_MID, R_P_UPPER, 0);
      SEQ_PC_W'(93): return make_instr(OP_ADD, T2, R_SQRT, T2, 0);
      SEQ_PC_W'(94): return make_instr(OP_LE, FL_ORDER_HIGH, R_P_LOWER, R_P_MID, 0);
      SEQ_PC_W'(95): return make_instr(OP_SUB, T4, T5, T4, 0);
      SEQ_PC_W'(96): return make_instr(OP_RECIP, T6, R_A, 0, 0);
      SEQ_PC_W'(97): return make_instr(OP_MUL, R_SQRT, T2, R_HALF, 0);
      SEQ_PC_W'(98): return make_instr(OP_RECIP, T2, R_SQRT, 0, 0);
      SEQ_PC_W'(99): return make_instr(OP_MUL, R_E, T4, T6, 0);
      SEQ_PC_W'(100): return make_instr(OP_MUL, T2, T1, T2, 0);
      SEQ_PC_W'(101): return make_instr(OP_MUL, T4, R_E, R_E, 0);
      SEQ_PC_W'(102): return make_instr(OP_ADD, T2, R_SQRT, T2, 0);
      SEQ_PC_W'(103): return make_instr(OP_SUB, T5, R_ONE, T4, 0);
      SEQ_PC_W'(104): return make_instr(OP_ADD, T6, R_ONE, T4, 0);
      SEQ_PC_W'(105): return make_instr(OP_MUL, R_SQRT, T2, R_HALF, 0);
      SEQ_PC_W'(106): return make_instr(OP_RECIP, T6, T6, 0, 0);
      SEQ_PC_W'(107): return make_instr(OP_MUL, T5, T5, R_A, 0);
      SEQ_PC_W'(108): return make_instr(OP_RECIP, T2, R_SQRT, 0, 0);
      SEQ_PC_W'(109): return make_instr(OP_RECIP, T7, T0, 0, 0);
      SEQ_PC_W'(110): return make_instr(OP_MUL, R_W, T5, T6, 0);
      SEQ_PC_W'(111): return make_instr(OP_MUL, T2, T1, T2, 0);
      SEQ_PC_W'(112): return make_instr(OP_MUL, T4, R_E, R_W, 0);
      SEQ_PC_W'(113): return make_instr(OP_LOAD, T1, SRC_K_SIGN, 0, 0);
      SEQ_PC_W'(114): return make_instr(OP_ADD, T2, R_SQRT, T2, 0);
      SEQ_PC_W'(115): return make_instr(OP_MUL, T4, T4, R_HALF, 0);
      SEQ_PC_W'(116): return make_instr(OP_LOAD, T5, SRC_K_BASE, 0, 0);
      SEQ_PC_W'(117): return make_instr(OP_MUL, R_SQRT, T2, R_HALF, 0);
      SEQ_PC_W'(118): return make_instr(OP_ADD, T4, R_P_MID, T4, 0);
      SEQ_PC_W'(119): return make_instr(OP_MUL, T2, R_SQRT, T7, 0);
      SEQ_PC_W'(120): return make_instr(OP_MUL, T4, T4, T1, 0);
      SEQ_PC_W'(121): return make_instr(OP_STORE, G_RESIDUAL, T2, 0, 24);
      SEQ_PC_W'(122): return make_instr(OP_ADD, R_K0, T5, T4, 0);
      SEQ_PC_W'(123): return make_instr(OP_LOAD, T0, SRC_STEP, 0, 0);
      SEQ_PC_W'(124): return make_instr(OP_LOAD, T1, SRC_FIRST, 0, 0);
      SEQ_PC_W'(125): return make_instr(OP_LOAD, T2, SRC_SIDEBAND, 0, 0);
      SEQ_PC_W'(126): return make_instr(OP_LOAD, T3, SRC_LO, 0, 16);
      SEQ_PC_W'(127): return make_instr(OP_LOAD, T4, SRC_STEP_ABS, 0, 0);
      SEQ_PC_W'(128): return make_instr(OP_MUL, T0, R_K0, T0, 0);
      SEQ_PC_W'(129): return make_instr(OP_MUL, T4, R_W, T4, 0);
      SEQ_PC_W'(130): return make_instr(OP_STORE, G_K0, R_K0, 0, 16);
      SEQ_PC_W'(131): return make_instr(OP_ADD, T0, T1, T0, 0);
      SEQ_PC_W'(132): return make_instr(OP_RECIP, T4, T4, 0, 0);
      SEQ_PC_W'(133): return make_instr(OP_MUL, T0, T0, T2, 0);
      SEQ_PC_W'(134): return make_instr(OP_ADD, T0, T3, T0, 0);
      SEQ_PC_W'(135): return make_instr(OP_MUL, R_QL, T0, T4, 0);
      SEQ_PC_W'(136): return make_instr(OP_STORE, G_QL, R_QL, 0, 8);
      SEQ_PC_W'(137): return make_instr(OP_VECT, T2, R_ONE, R_E, G_ATAN_E);
      SEQ_PC_W'(138): return make_instr(OP_ROT, R_COS, 0, 0, 0);
      SEQ_PC_W'(139): return make_instr(OP_LOAD, T3, SRC_ROTATE_G, 0, -32 - ROTATE_UNIT_LOG2);
      SEQ_PC_W'(140): return make_instr(OP_MUL, R_COS, R_COS, T3, 0);
      SEQ_PC_W'(141): return make_instr(OP_MUL, R_SIN, R_SIN, T3, 0);
      SEQ_PC_W'(142): return make_instr(OP_MUL, T4, R_RADIUS, R_COS, 0);
      SEQ_PC_W'(143): return make_instr(OP_MUL, T5, R_RADIUS, R_SIN, 0);
      SEQ_PC_W'(144): return make_instr(OP_ADD, T0, R_RADIUS, R_RADIUS, 0);
      SEQ_PC_W'(145): return make_instr(OP_SUB, R_P_X, R_CENTRE_X, T4, 0);
      SEQ_PC_W'(146): return make_instr(OP_SUB, R_P_Y, R_CENTRE_Y, T5, 0);
      SEQ_PC_W'(147): return make_instr(OP_VECT, T6, R_P_X, R_P_Y, G_ARG_P);
      SEQ_PC_W'(148): return make_instr(OP_MUL, R_P_MAG, T6, R_VECTOR_G, 0);
      SEQ_PC_W'(149): return make_instr(OP_MUL, T3, R_COS, R_P_X, 0);
      SEQ_PC_W'(150): return make_instr(OP_MUL, T4, R_SIN, R_P_Y, 0);
      SEQ_PC_W'(151): return make_instr(OP_RECIP, T1, R_P_MAG, 0, 0);
      SEQ_PC_W'(152): return make_instr(OP_STORE, G_P_MAG, R_P_MAG, 0, -RECORD_SHIFT);
      SEQ_PC_W'(153): return make_instr(OP_ADD, T3, T3, T4, 0);
      SEQ_PC_W'(154): return make_instr(OP_MUL, R_D, T0, T1, 0);
      SEQ_PC_W'(155): return make_instr(OP_MUL, T3, T3, T1, 0);
      SEQ_PC_W'(156): return make_instr(OP_STORE, G_DIAMETER, R_D, 0, 30);
      SEQ_PC_W'(157): return make_instr(OP_RECIP, T2, R_D, 0, 0);
      SEQ_PC_W'(158): return make_instr(OP_MUL, T3, R_D, T3, 0);
      SEQ_PC_W'(159): return make_instr(OP_ADD, T3, R_ONE, T3, 0);
      SEQ_PC_W'(160): return make_instr(OP_MUL, T2, R_QL, T2, 0);
      SEQ_PC_W'(161): return make_instr(OP_RECIP, T4, T3, 0, 0);
      SEQ_PC_W'(162): return make_instr(OP_LE, FL_QI_DENOM, T3, R_ZERO, 0);
      SEQ_PC_W'(163): return make_instr(OP_STORE, G_QC, T2, 0, 8);
      SEQ_PC_W'(164): return make_instr(OP_MUL, T4, R_QL, T4, 0);
      SEQ_PC_W'(165): return make_instr(OP_STORE, G_QI, T4, 0, 8);
      SEQ_PC_W'(166): return make_instr(OP_END, 0, 0, 0, 0);
      default: return make_instr(OP_END, 0, 0, 0, 0);
    endcase
  endfunction

endpackage
