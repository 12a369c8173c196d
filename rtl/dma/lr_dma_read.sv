// Reference prefetch: address walk of a read plan, read channel and entry FIFO.
module lr_dma_read
  import lr_pkg::*;
#(
    parameter  int unsigned PREFETCH    = 32,
    parameter  int unsigned OUTSTANDING = 8,
    localparam int unsigned LEN_W       = $clog2(AXI_MAX_BURST + 1)
) (
    input logic        clk,
    input logic        rst_n,
    input logic        halt,
    input logic        issue_enable,
    input logic [15:0] bus_timeout,

    input  logic      plan_valid,
    output logic      plan_ready,
    input  ref_plan_t plan,

    output logic        entry_valid,
    input  logic        entry_ready,
    output point_word_t entry,

    // AXI read channels
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    output logic                       error,
    output axi_resp_e                  error_resp,
    output logic      [AXI_ADDR_W-1:0] error_addr,
    output logic                       timeout
);

  localparam int unsigned COUNT_W = $clog2(PREFETCH + 1);
  localparam int unsigned BEATS_W = $clog2(PREFETCH + AXI_MAX_BURST + 1);
  localparam int unsigned MULT_W = SLOT_W + 1;

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_MULTIPLY,
    READ_ADDRESS,
    READ_RUN
  } read_state_e;

  read_state_e state;

  // A full burst must fit in the prefetch FIFO
  if (PREFETCH < AXI_MAX_BURST) begin : g_depth_check
    $error("PREFETCH must be at least AXI_MAX_BURST");
  end

  // PLAN
  logic [    AXI_ADDR_W-1:0] plan_base;
  logic [          SLOT_W:0] rec_slots;
  logic [      POINTS_W-1:0] rec_points;
  logic [        SLOT_W-1:0] first_pos;
  logic [        STEP_W-1:0] first_step;
  logic                      window;
  logic [    AXI_ADDR_W-1:0] entry_addr;
  logic [    AXI_ADDR_W-1:0] pos_addr;  // step 0 of the current grid position
  logic [        STEP_W-1:0] step;
  logic [              15:0] left;
  logic [              15:0] index;
  logic [$clog2(MULT_W)-1:0] mult_bit;

  // BURST SIZE
  logic [         LEN_W-1:0] burst_len;
  logic [               9:0] to_page;
  logic [        POINTS_W:0] to_carry;  // steps left in the current grid position
  logic                      single_slot;

  assign to_page     = 10'd512 - {1'b0, entry_addr[11:3]};
  assign to_carry    = {1'b0, rec_points} - {1'b0, POINTS_W'(step)};
  assign single_slot = (rec_slots == (SLOT_W + 1)'(1));

  always_comb begin
    burst_len = LEN_W'(AXI_MAX_BURST);
    if (left < 16'(burst_len)) begin
      burst_len = LEN_W'(left);
    end
    if (to_page < 10'(burst_len)) begin
      burst_len = LEN_W'(to_page);
    end
    if (window) begin
      if (!single_slot) begin
        burst_len = LEN_W'(1);
      end else if (to_carry < (POINTS_W + 1)'(burst_len)) begin
        burst_len = LEN_W'(to_carry);
      end
    end
  end

  // CREDIT
  logic [              BEATS_W-1:0] outstanding;
  logic [              BEATS_W-1:0] outstanding_next;
  logic [              BEATS_W-1:0] discard;
  logic [              COUNT_W-1:0] fifo_count;
  logic                             addr_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(OUTSTANDING+1)-1:0] addr_count;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             ar_valid_q;
  logic                             ar_load;
  logic                             beat_in;
  logic                             beat_bad;
  logic                             stop;

  assign ar_load = (state == READ_RUN) && (left != '0) && !ar_valid_q && addr_ready &&
      issue_enable && !halt && !stop &&
      (BEATS_W'(fifo_count) + outstanding + BEATS_W'(burst_len) <= BEATS_W'(PREFETCH));

  assign plan_ready = (state == READ_IDLE) && !halt && rst_n;
  assign outstanding_next = outstanding + (ar_load ? BEATS_W'(burst_len) : '0) - (beat_in ? BEATS_W'(1) : '0);

  // ADDRESS WALK
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= READ_IDLE;
      plan_base  <= '0;
      rec_slots  <= '0;
      rec_points <= '0;
      first_pos  <= '0;
      first_step <= '0;
      window     <= 1'b0;
      entry_addr <= '0;
      pos_addr   <= '0;
      step       <= '0;
      left       <= '0;
      index      <= '0;
      mult_bit   <= '0;
    end else if (halt || stop) begin
      state <= READ_IDLE;
      left  <= '0;
    end else begin
      case (state)
        READ_IDLE: begin
          if (plan_valid) begin
            plan_base  <= plan.base;
            rec_slots  <= plan.rec_slots;
            rec_points <= plan.rec_points;
            first_pos  <= plan.first_pos;
            first_step <= plan.first_step;
            window     <= plan.window;
            state      <= READ_MULTIPLY;
            step       <= plan.first_step;
            left       <= plan.count;
            index      <= 16'(plan.first_pos);
            mult_bit   <= '0;
          end
        end

        // Entry index first_step * rec_slots + first_pos by shift and add
        READ_MULTIPLY: begin
          if (((rec_slots >> mult_bit) & (SLOT_W + 1)'(1)) != '0) begin
            index <= index + (16'(first_step) << mult_bit);
          end
          mult_bit <= mult_bit + 1'b1;
          if (mult_bit == $clog2(MULT_W)'(MULT_W - 1)) begin
            state <= READ_ADDRESS;
          end
        end

        READ_ADDRESS: begin
          entry_addr <= plan_base + AXI_ADDR_W'({index, 3'b000});
          pos_addr   <= plan_base + AXI_ADDR_W'({first_pos, 3'b000});
          state      <= READ_RUN;
        end

        READ_RUN: begin
          if (ar_load) begin
            left <= left - 16'(burst_len);
            if (!window) begin
              entry_addr <= entry_addr + AXI_ADDR_W'({burst_len, 3'b000});
            end else if ((POINTS_W + 1)'(burst_len) == to_carry) begin
              step       <= '0;
              pos_addr   <= pos_addr + AXI_ADDR_W'(8);
              entry_addr <= pos_addr + AXI_ADDR_W'(8);
            end else begin
              step <= step + STEP_W'(burst_len);
              entry_addr <= entry_addr + (single_slot ? AXI_ADDR_W'({burst_len, 3'b000}) :
                                                        AXI_ADDR_W'({rec_slots, 3'b000}));
            end
          end
          if (left == '0) begin
            state <= READ_IDLE;
          end
        end

        // Coverage is off for the default arm, because the four states fill
        // the two-bit state register.
        // verilator coverage_off
        default: state <= READ_IDLE;
        // verilator coverage_on
      endcase
    end
  end

  // ADDRESS CHANNEL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q   <= 1'b0;
      m_axi_araddr <= '0;
      m_axi_arlen  <= '0;
    end else if (ar_load) begin
      ar_valid_q   <= 1'b1;
      m_axi_araddr <= entry_addr;
      m_axi_arlen  <= AXI_LEN_W'(burst_len - 1'b1);
    end else if (m_axi_arready) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign m_axi_arvalid = ar_valid_q && rst_n;
  assign m_axi_arid    = '0;
  assign m_axi_arsize  = 3'd3;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;

  // BURST ADDRESSES FOR ERROR REPORTS
  logic [AXI_ADDR_W-1:0] burst_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  burst_addr_valid;  // read by the bound checker
  logic                  prefetch_ready;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  lr_fifo #(
      .WIDTH(AXI_ADDR_W),
      .DEPTH(OUTSTANDING)
  ) u_addr (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (ar_load),
      .in_ready (addr_ready),
      .in_data  (entry_addr),
      .out_valid(burst_addr_valid),
      .out_ready(beat_in && m_axi_rlast),
      .out_data (burst_addr),
      .count    (addr_count)
  );

  // READ DATA
  // Space for every beat is reserved before its burst is issued, so the data
  // channel is never stalled. After a halt or an error response the beats
  // still in flight are counted off and dropped.
  assign m_axi_rready = rst_n;
  assign beat_in      = m_axi_rvalid && rst_n && (m_axi_rid == '0);
  assign beat_bad     = beat_in && (discard == '0) && (m_axi_rresp != AXI_OKAY);
  assign stop         = beat_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      discard     <= '0;
    end else begin
      outstanding <= outstanding_next;
      if (halt || beat_bad) begin
        discard <= outstanding_next;
      end else if (beat_in && (discard != '0)) begin
        discard <= discard - 1'b1;
      end
    end
  end

  lr_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(PREFETCH)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (halt),
      .in_valid (beat_in && (discard == '0) && !beat_bad),
      .in_ready (prefetch_ready),
      .in_data  (m_axi_rdata),
      .out_valid(entry_valid),
      .out_ready(entry_ready),
      .out_data (entry),
      .count    (fifo_count)
  );

  // RESPONSE TIMER
  logic [15:0] timer;

  always_ff @(posedge clk) begin
    if (!rst_n || (outstanding == '0) || beat_in) begin
      timer <= '0;
    end else if (timer != 16'hFFFF) begin
      timer <= timer + 1'b1;
    end
  end

  assign timeout    = (bus_timeout != '0) && (timer >= bus_timeout);
  assign error      = beat_bad;
  assign error_resp = axi_resp_e'(m_axi_rresp);
  assign error_addr = burst_addr;

endmodule
