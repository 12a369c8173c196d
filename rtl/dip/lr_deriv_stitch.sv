// Head window store and stitch pass source of the derivative filter.
module lr_deriv_stitch
  import lr_pkg::*;
  import lr_dip_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      flush,
    input  logic                      start,
    input  logic                      enable,       // comb search with at least two sub-bands
    input  logic       [  SLOT_W-1:0] top_pos,      // position of the highest sub-band
    input  logic       [POINTS_W-1:0] points,       // points per sub-band
    input  logic       [  FREQ_W-1:0] step_word,
    input  logic                      live_accept,
    /* verilator lint_off UNUSEDSIGNAL */
    input  filter_in_t                live_point,   // its end marks are not needed here
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      active,       // stitch pass running, input closed
    output logic                      out_valid,
    output filter_in_t                out_point,
    input  logic                      out_accept
);

  localparam int unsigned SLOT_BITS = (NUM_SLOTS > 1) ? $clog2(NUM_SLOTS) : 1;
  localparam int unsigned HEAD_BITS = $clog2(HEAD_POINTS);
  localparam int unsigned HEAD_COUNT_W = HEAD_BITS + 1;
  localparam int unsigned ADDR_W = SLOT_BITS + HEAD_BITS;

  typedef struct packed {
    logic [MAG_W-1:0] mag;
    point_flags_t     flags;
  } head_t;

  // HEAD WINDOW
  // The window is written by the live sweep and read only by the stitch pass
  // that follows it, so single-port RAM serves. Banks of four slots (256
  // entries) match the single-port macro depth that the RAM wrapper maps.
  localparam int unsigned BANK_SLOTS = (NUM_SLOTS < 4) ? NUM_SLOTS : 4;
  localparam int unsigned BANKS = NUM_SLOTS / BANK_SLOTS;
  localparam int unsigned BANK_BITS = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_SLOTS * HEAD_POINTS);

  logic [NUM_SLOTS-1:0][HEAD_COUNT_W-1:0] head_count;
  logic [SLOT_BITS-1:0] live_slot;
  logic head_write;
  logic head_read;
  logic [ADDR_W-1:0] write_addr;
  logic [ADDR_W-1:0] read_addr;
  logic [ADDR_W-1:0] head_addr;
  logic [BANK_BITS-1:0] read_bank;
  head_t [BANKS-1:0] bank_data;
  head_t head_data;

  assign live_slot  = live_point.slot[SLOT_BITS-1:0];
  assign head_write = live_accept && (head_count[live_slot] != HEAD_COUNT_W'(HEAD_POINTS));
  assign write_addr = {live_slot, head_count[live_slot][HEAD_BITS-1:0]};
  assign head_addr  = head_write ? write_addr : read_addr;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      head_count <= '0;
    end else if (head_write) begin
      head_count[live_slot] <= head_count[live_slot] + 1'b1;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic selected;

    if (BANKS > 1) begin : g_select
      assign selected = (head_addr[ADDR_W-1-:BANK_BITS] == BANK_BITS'(bank));
    end else begin : g_single
      assign selected = 1'b1;
    end

    lr_ram_sp #(
        .DEPTH(BANK_SLOTS * HEAD_POINTS),
        .WIDTH($bits(head_t))
    ) u_head (
        .clk  (clk),
        .cs   (selected && (head_write || head_read)),
        .we   (head_write),
        .addr (head_addr[BANK_ADDR_W-1:0]),
        .wdata(head_t'{live_point.mag, live_point.flags}),
        .rdata(bank_data[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (head_read) begin
      read_bank <= (BANKS > 1) ? read_addr[ADDR_W-1-:BANK_BITS] : '0;
    end
  end

  assign head_data = bank_data[read_bank];

  // SUB-BAND ENDS
  // Each slot remembers its slot at each comb position and the step and
  // frequency of its last live point, where its stitch pass carries on.
  logic [NUM_SLOTS-1:0][SLOT_W-1:0] pos_slot;
  logic [NUM_SLOTS-1:0][STEP_W-1:0] end_step;
  logic [NUM_SLOTS-1:0][FREQ_W-1:0] end_freq;

  always_ff @(posedge clk) begin
    if (live_accept) begin
      pos_slot[live_point.slot_pos[SLOT_BITS-1:0]] <= live_point.slot;
      end_step[live_slot] <= live_point.step;
      end_freq[live_slot] <= live_point.freq;
    end else if (out_accept) begin
      end_step[out_point.slot[SLOT_BITS-1:0]] <= out_point.step;
      end_freq[out_point.slot[SLOT_BITS-1:0]] <= out_point.freq;
    end
  end

  // PASS SEQUENCE
  // Row major over the head window, positions ascending in a row, as a comb
  // releases its rows, so the pacing matches the live stream.
  typedef enum logic [1:0] {
    PASS_IDLE,
    PASS_READ,
    PASS_OFFER
  } pass_state_e;

  pass_state_e                 state;
  logic        [HEAD_BITS-1:0] row;
  logic        [   SLOT_W-1:0] pos;
  logic        [HEAD_BITS-1:0] last_row;
  logic                        final_point;

  assign last_row = (points < POINTS_W'(HEAD_POINTS)) ? HEAD_BITS'(points - 1'b1) : '1;
  assign final_point = (row == last_row) && (pos == top_pos - 1'b1);
  logic [SLOT_BITS-1:0] next_pos;
  assign next_pos  = pos[SLOT_BITS-1:0] + 1'b1;
  assign read_addr = {pos_slot[next_pos][SLOT_BITS-1:0], row};
  assign head_read = (state == PASS_READ);

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      state <= PASS_IDLE;
      row   <= '0;
      pos   <= '0;
    end else begin
      case (state)
        PASS_IDLE: begin
          if (enable && live_accept && live_point.sweep_last) begin
            state <= PASS_READ;
            row   <= '0;
            pos   <= '0;
          end
        end
        PASS_READ: state <= PASS_OFFER;
        default: begin
          if (out_accept) begin
            if (final_point) begin
              state <= PASS_IDLE;
            end else begin
              state <= PASS_READ;
              if (pos == top_pos - 1'b1) begin
                pos <= '0;
                row <= row + 1'b1;
              end else begin
                pos <= pos + 1'b1;
              end
            end
          end
        end
      endcase
    end
  end

  // STITCH POINT
  logic [SLOT_BITS-1:0] own_slot;
  assign own_slot = pos_slot[pos[SLOT_BITS-1:0]][SLOT_BITS-1:0];

  always_comb begin
    out_point            = '0;
    out_point.mag        = head_data.mag;
    out_point.flags      = head_data.flags;
    out_point.slot       = pos_slot[pos[SLOT_BITS-1:0]];
    out_point.slot_pos   = pos;
    out_point.step       = end_step[own_slot] + 1'b1;
    out_point.freq       = end_freq[own_slot] + step_word;
    out_point.last       = (row == last_row);
    out_point.sweep_last = final_point;
    out_point.stitch     = 1'b1;
  end

  assign out_valid = (state == PASS_OFFER);
  assign active = (state != PASS_IDLE);

endmodule
