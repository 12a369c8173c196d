// Window store of the circle fit, with two banks of points and the passes over them.
module lr_fit_store
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS  = 16,
    parameter int unsigned BANK_DEPTH = FIT_BANK_DEPTH  // smaller only in proofs
) (
    input logic clk,
    input logic rst_n,

           lr_job_if.unit       job,
           lr_stream_if.monitor points,
    /* verilator lint_off UNUSEDSIGNAL */
    // The flags are taken from the point on the stream
    input  point_word_t         point_word,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                window_valid,
    input  logic                window_ready,
    output fit_window_t         window,
    input  logic                pass_start,
    input  logic                pass_ends,
    output logic                pass_valid,
    output fit_point_t          pass_point,
    input  logic                window_done,
    output logic                busy
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned ENTRY_W = 64;
  localparam int unsigned CONJ_W = MANT_W + 1;  // a conjugated -2^23 needs one more bit
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned WIDE_W = FIT_COORD_W + 1;
  localparam int unsigned SLOT_BITS = $clog2(NUM_SLOTS);

  typedef enum logic [1:0] {
    BANK_FREE,
    BANK_WRITE,
    BANK_WAIT,
    BANK_FIT
  } bank_state_e;

  // Stored entry, already conjugated for the lower sideband
  typedef struct packed {
    logic [ENTRY_W-MANT_W-CONJ_W-EXP_W-1:0] unused;
    logic signed [MANT_W-1:0]               mant_i;
    logic signed [CONJ_W-1:0]               mant_q;
    logic signed [EXP_W-1:0]                exp;
  } entry_t;

  logic flush;
  logic fit_job;
  logic take;
  logic take_first;
  logic take_next;
  logic take_last;

  assign flush      = job.halt || job.start || !job.active;
  assign fit_job    = (job.desc.kind == JOB_TRACK) && job.desc.fit;
  assign take       = points.valid && points.ready && fit_job && !flush;
  assign take_first = take && (points.data.step == '0);
  assign take_last  = take && points.data.last;

  // BANK STATE
  bank_state_e [BANKS-1:0] bank_state;
  fit_window_t [BANKS-1:0] bank_window;
  logic        [BANKS-1:0] bank_free;
  logic                    writing;
  logic                    write_bank;
  logic                    start_bank;
  logic                    start_room;
  logic                    older_bank;  // of two waiting windows, the one stored first
  logic                    present_bank;
  logic                    fit_bank;
  logic                    accept;

  // A bank whose fit ends in this cycle takes the next window's first write
  // in the next cycle, when its old window is no longer read.
  for (genvar b = 0; b < BANKS; b++) begin : g_free
    assign bank_free[b] = (bank_state[b] == BANK_FREE) ||
        ((bank_state[b] == BANK_FIT) && window_done && (fit_bank == 1'(b)));
  end

  assign start_room = writing || (bank_free != '0);
  assign start_bank = writing ? write_bank : !bank_free[0];
  assign take_next = take && !take_first && writing;

  assign present_bank = ((bank_state[0] == BANK_WAIT) && (bank_state[1] == BANK_WAIT)) ?
      older_bank : (bank_state[1] == BANK_WAIT);
  assign window_valid = (bank_state[0] == BANK_WAIT || bank_state[1] == BANK_WAIT) &&
      (bank_state[0] != BANK_FIT) && (bank_state[1] != BANK_FIT);
  assign window = bank_window[present_bank];
  assign accept = window_valid && window_ready;
  assign busy = (bank_state[0] != BANK_FREE) || (bank_state[1] != BANK_FREE);

  // WINDOW BOOKKEEPING
  logic        [ POINTS_W-1:0] count;
  logic signed [    EXP_W-1:0] scale;
  logic                        flagged;
  logic        [   FREQ_W-1:0] first_freq;
  logic        [   SLOT_W-1:0] slot;
  logic        [NUM_SLOTS-1:0] slot_seen;
  logic        [NUM_SLOTS-1:0] slot_wide;
  logic        [ POINTS_W-1:0] next_count;
  logic signed [    EXP_W-1:0] next_scale;
  logic                        next_flagged;
  logic        [   SLOT_W-1:0] next_slot;
  logic        [ POINTS_W-1:0] wide_points;
  logic                        point_flagged;
  fit_window_e                 next_kind;
  logic        [SLOT_BITS-1:0] slot_index;
  logic                        slot_in_range;
  logic                        slot_known;
  logic                        slot_had_wide;

  assign point_flagged = points.data.word.flags.adc_over || points.data.word.flags.gap ||
      points.data.word.flags.unlock || points.data.word.flags.clamp ||
      points.data.word.flags.flagged;

  always_comb begin
    if (take_first) begin
      next_count   = POINTS_W'(1);
      next_scale   = point_word.exp;
      next_flagged = point_flagged;
      next_slot    = points.data.slot;
    end else begin
      next_count   = count + 1'b1;
      next_scale   = (point_word.exp > scale) ? point_word.exp : scale;
      next_flagged = flagged || point_flagged;
      next_slot    = slot;
    end
  end

  // Window kind from the slot's earlier windows in this job
  assign wide_points   = job.desc.points << 1;
  assign slot_index    = next_slot[SLOT_BITS-1:0];
  assign slot_in_range = 32'(next_slot) < NUM_SLOTS;
  assign slot_known    = slot_in_range && slot_seen[slot_index];
  assign slot_had_wide = slot_in_range && slot_wide[slot_index];

  always_comb begin
    if (!slot_known) begin
      next_kind = FIT_FIRST;
    end else if (next_count != wide_points) begin
      next_kind = FIT_REMEASURE;
    end else if (slot_had_wide) begin
      next_kind = FIT_WIDE_REMEASURE;
    end else begin
      next_kind = FIT_WIDE;
    end
  end

  always_ff @(posedge clk) begin
    if (take_first || take_next) begin
      count   <= next_count;
      scale   <= next_scale;
      flagged <= next_flagged;
      slot    <= next_slot;
    end
    if (take_first) begin
      first_freq <= points.data.freq;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      bank_state <= {BANKS{BANK_FREE}};
      writing    <= 1'b0;
      write_bank <= 1'b0;
      older_bank <= 1'b0;
      fit_bank   <= 1'b0;
      slot_seen  <= '0;
      slot_wide  <= '0;
    end else begin
      if (window_done && (bank_state[fit_bank] == BANK_FIT)) begin
        bank_state[fit_bank] <= BANK_FREE;
      end

      if (accept) begin
        bank_state[present_bank] <= BANK_FIT;
        fit_bank <= present_bank;
      end

      // A step 0 point starts a window, also over one that never got its last
      // point, which is then dropped unfitted.
      if (take_first && start_room) begin
        write_bank <= start_bank;
        writing    <= !take_last;
        bank_state[start_bank] <= take_last ? BANK_WAIT : BANK_WRITE;
      end else if (take_next && take_last) begin
        writing <= 1'b0;
        bank_state[write_bank] <= BANK_WAIT;
      end

      if ((take_first && start_room) || take_next) begin
        if (take_last) begin
          older_bank <= (bank_state[!start_bank] == BANK_WAIT) ? !start_bank : start_bank;
          if (slot_in_range) begin
            slot_seen[slot_index] <= 1'b1;
            if (next_count == wide_points) begin
              slot_wide[slot_index] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // The window's description is formed with its last point
  always_ff @(posedge clk) begin
    if (take_last && ((take_first && start_room) || take_next)) begin
      bank_window[start_bank].slot       <= next_slot;
      bank_window[start_bank].window     <= next_kind;
      bank_window[start_bank].points     <= next_count;
      bank_window[start_bank].scale      <= next_scale;
      bank_window[start_bank].flagged    <= next_flagged;
      bank_window[start_bank].first_freq <= take_first ? points.data.freq : first_freq;
      bank_window[start_bank].reversed   <= job.cfg.lo_freq[31] ^ job.desc.step[31];
    end
  end

  // BANK WRITE
  // Each point is written in the cycle after it is taken.
  logic                write_valid;
  logic   [ADDR_W-1:0] write_addr;
  entry_t              write_entry;
  logic                write_to;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= (take_first && start_room) || take_next;
    end
  end

  always_ff @(posedge clk) begin
    write_addr         <= ADDR_W'(next_count - 1'b1);
    write_to           <= start_bank;
    write_entry        <= '0;
    write_entry.mant_i <= point_word.mant_i;
    write_entry.exp    <= point_word.exp;
    if (job.cfg.lo_freq[31]) begin
      write_entry.mant_q <= -{point_word.mant_q[MANT_W-1], point_word.mant_q};
    end else begin
      write_entry.mant_q <= {point_word.mant_q[MANT_W-1], point_word.mant_q};
    end
  end

  // PASS READ
  // A pass may be requested in the cycle its window is accepted.
  logic              reading;
  logic              read_ends;
  logic              read_bank;
  logic [STEP_W-1:0] read_position;
  logic [ADDR_W-1:0] read_addr;
  logic [STEP_W-1:0] read_final;
  logic              read_reversed;
  logic              read_last;
  logic              pass_bank;
  logic              pass_reversed;
  logic [STEP_W-1:0] pass_final;

  assign pass_bank     = accept ? present_bank : fit_bank;
  assign pass_reversed = bank_window[pass_bank].reversed;
  assign pass_final    = STEP_W'(bank_window[pass_bank].points - 1'b1);
  assign read_last     = read_position == read_final;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      reading <= 1'b0;
    end else if (pass_start) begin
      reading <= 1'b1;
    end else if (read_last) begin
      reading <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_start) begin
      read_ends     <= pass_ends;
      read_bank     <= pass_bank;
      read_final    <= pass_final;
      read_reversed <= pass_reversed;
      read_position <= '0;
      read_addr     <= pass_reversed ? ADDR_W'(pass_final) : '0;
    end else if (reading) begin
      if (read_ends) begin
        read_position <= read_final;
        read_addr     <= read_reversed ? '0 : ADDR_W'(read_final);
      end else begin
        read_position <= read_position + 1'b1;
        read_addr     <= read_reversed ? read_addr - 1'b1 : read_addr + 1'b1;
      end
    end
  end

  // BANKS
  logic [BANKS-1:0] ram_cs;
  logic [BANKS-1:0] ram_we;
  logic [BANKS-1:0][ADDR_W-1:0] ram_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t [BANKS-1:0] ram_rdata;  // padding bits unread
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign ram_we[b]   = write_valid && (write_to == 1'(b));
    assign ram_cs[b]   = ram_we[b] || (reading && (read_bank == 1'(b)));
    assign ram_addr[b] = ram_we[b] ? write_addr : read_addr;

    lr_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .clk  (clk),
        .cs   (ram_cs[b]),
        .we   (ram_we[b]),
        .addr (ram_addr[b]),
        .wdata(write_entry),
        .rdata(ram_rdata[b])
    );
  end

  // PASS PIPELINE
  // Each bank's read data go straight into flops, with the bank chosen after
  // them, because the macro's read data come over 7 ns after the clock.
  logic                     data_valid;
  logic        [STEP_W-1:0] data_position;
  logic                     data_last;
  logic                     data_bank;
  logic                     entry_valid;
  logic        [STEP_W-1:0] entry_position;
  logic                     entry_last;
  logic                     entry_bank;
  logic signed [MANT_W-1:0] bank_i         [BANKS];
  logic signed [CONJ_W-1:0] bank_q         [BANKS];
  logic signed [ EXP_W-1:0] bank_exp       [BANKS];
  logic signed [MANT_W-1:0] entry_i;
  logic signed [CONJ_W-1:0] entry_q;
  logic signed [ EXP_W-1:0] entry_exp;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      data_valid  <= 1'b0;
      entry_valid <= 1'b0;
      pass_valid  <= 1'b0;
    end else begin
      data_valid  <= reading;
      entry_valid <= data_valid;
      pass_valid  <= entry_valid;
    end
  end

  always_ff @(posedge clk) begin
    data_position  <= read_position;
    data_last      <= read_last;
    data_bank      <= read_bank;
    entry_position <= data_position;
    entry_last     <= data_last;
    entry_bank     <= data_bank;
    for (int b = 0; b < BANKS; b++) begin
      bank_i[b]   <= ram_rdata[b].mant_i;
      bank_q[b]   <= ram_rdata[b].mant_q;
      bank_exp[b] <= ram_rdata[b].exp;
    end
  end

  assign entry_i   = bank_i[entry_bank];
  assign entry_q   = bank_q[entry_bank];
  assign entry_exp = bank_exp[entry_bank];

  // COMMON SCALE
  logic signed [      EXP_W-1:0] pass_scale;
  logic        [        EXP_W:0] exp_gap;
  logic        [    SHIFT_W-1:0] shift;
  logic signed [FIT_COORD_W-1:0] wide_i;
  logic signed [     WIDE_W-1:0] wide_q;
  logic signed [FIT_COORD_W-1:0] shifted_i;
  logic signed [     WIDE_W-1:0] shifted_q;

  localparam logic signed [WIDE_W-1:0] COORD_MAX = WIDE_W'((1 << (FIT_COORD_W - 1)) - 1);

  // A gap of 31 or more leaves only the sign, as a shift by 31 does
  assign pass_scale = bank_window[read_bank].scale;
  assign exp_gap    = {pass_scale[EXP_W-1], pass_scale} - {entry_exp[EXP_W-1], entry_exp};
  assign shift      = (exp_gap >= (EXP_W + 1)'(2 ** SHIFT_W - 1)) ? '1 : SHIFT_W'(exp_gap);
  assign wide_i     = {entry_i, FIT_FRAC_W'(0)};
  assign wide_q     = {entry_q, FIT_FRAC_W'(0)};
  assign shifted_i  = wide_i >>> shift;
  assign shifted_q  = wide_q >>> shift;

  // Only a conjugated -2^23 at the window's own scale overflows
  always_ff @(posedge clk) begin
    pass_point.x     <= shifted_i;
    pass_point.y     <= (shifted_q > COORD_MAX) ? FIT_COORD_W'(COORD_MAX) : FIT_COORD_W'(shifted_q);
    pass_point.index <= entry_position;
    pass_point.last  <= entry_last;
  end

endmodule
