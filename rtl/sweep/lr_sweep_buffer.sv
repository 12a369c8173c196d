// Two-bank segment buffer, written from the demodulator dump and drained one row at a time.
module lr_sweep_buffer
  import lr_pkg::*;
#(
    parameter  int unsigned NUM_SLOTS     = 16,
    parameter  int unsigned OUT_DEPTH     = 4,
    parameter  int unsigned SEGMENT_STEPS = SEG_STEPS,
    localparam int unsigned SLOT_BITS     = $clog2(NUM_SLOTS),
    localparam int unsigned ROW_BITS      = $clog2(SEGMENT_STEPS),
    localparam int unsigned BANK_DEPTH    = SEGMENT_STEPS * NUM_SLOTS,
    localparam int unsigned ADDR_W        = $clog2(BANK_DEPTH),
    localparam int unsigned OUT_W         = $clog2(OUT_DEPTH + 1)
) (
    input logic                clk,
    input logic                rst_n,
    input logic                flush,
    input logic                start,
    input logic [  FREQ_W-1:0] step_freq_word,
    input logic [POINTS_W-1:0] points,

    // Job constants
    input logic [NUM_SLOTS-1:0][SLOT_W-1:0] pos_slot,
    input logic [     SLOT_W:0]             slot_count,
    input logic [NUM_SLOTS-1:0][FREQ_W-1:0] offset,
    input logic                             track,
    input logic                             window_mode, // measuring re-search windows

    // Measure side
    input  logic        seg_begin,
    input  logic        write_en,
    input  logic        wr_bank,
    input  logic        dump_valid,
    input  dump_t       dump_data,
    output logic  [4:0] rows_written,
    output logic        seg_clipped,
    output logic        seg_gap,
    output logic  [1:0] bank_free,

    // Release of a measured bank
    input logic                   release_seg,
    input logic [            4:0] release_steps,
    input logic                   release_retried,
    input logic                   release_flagged,
    input logic                   release_unlock,
    input logic [SEG_INDEX_W-1:0] release_index,
    input logic [     SLOT_W-1:0] release_slot,
    input logic [     FREQ_W-1:0] release_freq,
    input logic                   release_final,
    input logic                   release_window_end,
    input logic                   release_window_first,  // first segment of a window
    input logic [     SLOT_W-1:0] release_first_pos,
    input logic [     STEP_W-1:0] release_first_step,

    // Drain towards the release stage
    input  logic   [OUT_W-1:0] out_count,
    output logic               out_push,
    output point_t             out_point
);

  // BANK STATE
  logic [       1:0]                  full;
  logic [       1:0][            4:0] bank_steps;
  logic [       1:0][SEG_INDEX_W-1:0] bank_index;
  logic [       1:0]                  bank_retried;
  logic [       1:0]                  bank_flagged;
  logic [       1:0]                  bank_unlock;
  logic [       1:0][     SLOT_W-1:0] bank_slot;
  logic [       1:0][     FREQ_W-1:0] row_freq;  // position 0 of the row to drain in each bank
  logic [       1:0]                  bank_final;
  logic [       1:0]                  bank_window;
  logic [       1:0]                  bank_window_end;
  logic [       1:0]                  bank_window_first;
  logic [       1:0][     SLOT_W-1:0] bank_first_pos;
  logic [       1:0][     STEP_W-1:0] bank_first_step;

  // MEASURE SIDE
  logic [  SLOT_W:0]                  beats_in_row;
  logic [  SLOT_W:0]                  row_beats;
  logic                               write;
  logic [ADDR_W-1:0]                  write_addr;

  // A window is one slot, whatever the comb of the job's own sweep
  assign row_beats = window_mode ? (SLOT_W + 1)'(1) : slot_count;

  assign write = dump_valid && write_en;
  assign write_addr = {rows_written[ROW_BITS-1:0], dump_data.slot[SLOT_BITS-1:0]};


  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      beats_in_row <= '0;
      rows_written <= '0;
      seg_clipped  <= 1'b0;
      seg_gap      <= 1'b0;
    end else if (seg_begin) begin
      beats_in_row <= '0;
      rows_written <= '0;
      seg_clipped  <= 1'b0;
      seg_gap      <= 1'b0;
    end else if (write) begin
      if (beats_in_row == row_beats - 1'b1) begin
        beats_in_row <= '0;
        rows_written <= rows_written + 1'b1;
      end else begin
        beats_in_row <= beats_in_row + 1'b1;
      end
      if (dump_data.word.flags.adc_over || dump_data.word.flags.dac_clip) begin
        seg_clipped <= 1'b1;
      end
      if (dump_data.word.flags.gap) begin
        seg_gap <= 1'b1;
      end
    end
  end

  // DRAIN SIDE
  logic                           rd_bank;
  logic        [       3:0]       row;
  logic        [SLOT_W-1:0]       pos;
  logic                           issue;
  logic        [SLOT_W-1:0]       issue_slot;
  logic        [STEP_W-1:0]       issue_step;
  logic        [SLOT_W-1:0]       issue_pos;
  logic                           single;
  logic                           drain_window;
  logic        [SLOT_W-1:0]       walk_pos;
  logic        [STEP_W-1:0]       walk_step;
  logic        [SLOT_W-1:0]       grid_pos;
  logic        [STEP_W-1:0]       grid_step;
  logic                           row_end;
  logic                           bank_end;
  logic                           pipe_valid;
  logic                           pipe_bank;
  point_t                         pipe_point;
  logic        [FREQ_W-1:0]       pipe_offset;
  logic        [       1:0][63:0] rdata;
  point_word_t                    stored;

  assign drain_window = bank_window[rd_bank];
  assign single = track || drain_window;
  assign issue_slot = single ? bank_slot[rd_bank] : pos_slot[pos[SLOT_BITS-1:0]];
  assign row_end = drain_window || (pos == SLOT_W'(slot_count - 1'b1));

  // GRID WALK
  // Window points walk the grid of the job's own sweep, from the first
  // point's position and step, and carry into the next position after P - 1.
  // A track job has no recorded grid, so its windows count steps on.
  always_comb begin
    if (bank_window_first[rd_bank] && (row == '0)) begin
      grid_pos  = bank_first_pos[rd_bank];
      grid_step = bank_first_step[rd_bank];
    end else begin
      grid_pos  = walk_pos;
      grid_step = walk_step;
    end
  end

  assign issue_step = drain_window ? grid_step : STEP_W'({bank_index[rd_bank], row[ROW_BITS-1:0]});
  assign issue_pos = drain_window ? grid_pos : pos;
  assign bank_end = row_end && ({1'b0, row} == bank_steps[rd_bank] - 1'b1);

  // One read in flight is counted against the room in the output FIFO
  assign issue = full[rd_bank] && ((OUT_W + 1)'(out_count) + (OUT_W + 1)'(pipe_valid) <
      (OUT_W + 1)'(OUT_DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      full              <= '0;
      bank_steps        <= '0;
      bank_index        <= '0;
      bank_retried      <= '0;
      bank_flagged      <= '0;
      bank_unlock       <= '0;
      bank_slot         <= '0;
      bank_final        <= '0;
      bank_window       <= '0;
      bank_window_end   <= '0;
      bank_window_first <= '0;
      bank_first_pos    <= '0;
      bank_first_step   <= '0;
      row_freq          <= '0;
      rd_bank           <= 1'b0;
      row               <= '0;
      pos               <= '0;
      walk_pos          <= '0;
      walk_step         <= '0;
    end else begin
      if (release_seg) begin
        full[wr_bank]              <= 1'b1;
        bank_steps[wr_bank]        <= release_steps;
        bank_index[wr_bank]        <= release_index;
        bank_retried[wr_bank]      <= release_retried;
        bank_flagged[wr_bank]      <= release_flagged;
        bank_unlock[wr_bank]       <= release_unlock;
        bank_slot[wr_bank]         <= release_slot;
        row_freq[wr_bank]          <= release_freq;
        bank_final[wr_bank]        <= release_final;
        bank_window[wr_bank]       <= window_mode;
        bank_window_end[wr_bank]   <= release_window_end;
        bank_window_first[wr_bank] <= release_window_first;
        bank_first_pos[wr_bank]    <= release_first_pos;
        bank_first_step[wr_bank]   <= release_first_step;
      end
      if (issue && drain_window) begin
        if (!track && ({1'b0, grid_step} == points - 1'b1)) begin
          walk_pos  <= grid_pos + 1'b1;
          walk_step <= '0;
        end else begin
          walk_pos  <= grid_pos;
          walk_step <= grid_step + 1'b1;
        end
      end
      if (issue) begin
        if (row_end) begin
          pos               <= '0;
          row               <= row + 1'b1;
          row_freq[rd_bank] <= row_freq[rd_bank] + step_freq_word;
        end else begin
          pos <= pos + 1'b1;
        end
        if (bank_end) begin
          full[rd_bank] <= 1'b0;
          rd_bank       <= !rd_bank;
          row           <= '0;
        end
      end
    end
  end

  assign bank_free = ~full;

  // READ PIPELINE
  // The slot offset is added after the pipeline register, beside the read
  // data, because the slot select behind the bank select leaves no room for
  // the adder in the issue cycle.
  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      pipe_valid  <= 1'b0;
      pipe_bank   <= 1'b0;
      pipe_point  <= '0;
      pipe_offset <= '0;
    end else begin
      pipe_valid <= issue;
      if (issue) begin
        pipe_bank <= rd_bank;
        pipe_point <= '0;
        pipe_point.slot <= issue_slot;
        pipe_point.slot_pos <= issue_pos;
        pipe_point.step <= issue_step;
        pipe_point.freq <= row_freq[rd_bank];
        pipe_offset <= drain_window ? '0 : offset[issue_slot[SLOT_BITS-1:0]];
        pipe_point.last               <= drain_window ? (bank_window_end[rd_bank] && bank_end) :
            ({1'b0, issue_step} == points - 1'b1);
        pipe_point.sweep_last <= bank_final[rd_bank] && bank_end;
        pipe_point.word.flags.retried <= bank_retried[rd_bank];
        pipe_point.word.flags.flagged <= bank_flagged[rd_bank];
        pipe_point.word.flags.unlock <= bank_unlock[rd_bank];
      end
    end
  end

  always_comb begin
    stored = point_word_t'(rdata[pipe_bank]);
    out_point = pipe_point;
    out_point.freq = pipe_point.freq + pipe_offset;
    out_point.word = stored;
    out_point.word.flags.retried = stored.flags.retried || pipe_point.word.flags.retried;
    out_point.word.flags.flagged = stored.flags.flagged || pipe_point.word.flags.flagged;
    out_point.word.flags.unlock = stored.flags.unlock || pipe_point.word.flags.unlock;
  end
  assign out_push = pipe_valid;

  // BANKS
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic              bank_write;
    logic              bank_read;
    logic [ADDR_W-1:0] addr;

    assign bank_write = write && (wr_bank == 1'(bank));
    assign bank_read = issue && (rd_bank == 1'(bank));
    assign addr = bank_write ? write_addr : {row[ROW_BITS-1:0], issue_slot[SLOT_BITS-1:0]};

    lr_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(64)
    ) u_ram (
        .clk  (clk),
        .cs   (bank_write || bank_read),
        .we   (bank_write),
        .addr (addr),
        .wdata(dump_data.word),
        .rdata(rdata[bank])
    );
  end

endmodule
