// APB4 register file with the job queue, the tone table and the host status.
module lr_regs
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16,
    parameter int unsigned LANES     = 4
) (
    input logic clk,
    input logic rst_n,

    // APB4 target
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic                  pready,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pslverr,

    lr_job_if.dispatcher        sweep_job,
    lr_job_if.dispatcher        pulse_job,
    lr_tone_table_if.table_side tone_table,
    lr_pulse_state_if.sink      pulse_state,
    lr_dma_csr_if.regs          dma_csr,
    lr_err_event_if.monitor     err_events,

    // Host writes to the pulse-side memories
    output logic        host_mem_wr,
    output logic [ 1:0] host_mem_sel,
    output logic [15:0] host_mem_addr,
    output logic [31:0] host_mem_wdata,

    output logic irq
);

  // ADDRESS MAP
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_PUSH = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_SWEEP_RUN = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_SWEEP_ABORT = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_SWEEP_FAIL_ADDR = 12'h058;
  localparam logic [APB_ADDR_W-1:0] ADDR_PULSE_RUN = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_PULSE_ABORT = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_PULSE_FAIL_ADDR = 12'h068;
  localparam logic [APB_ADDR_W-1:0] ADDR_SHOT_DROPS = 12'h260;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAND_DROPS = 12'h264;
  localparam logic [APB_ADDR_W-1:0] ADDR_TONE_COMMIT = 12'h500;
  localparam logic [APB_ADDR_W-1:0] ADDR_TONE_PENDING = 12'h504;
  localparam logic [APB_ADDR_W-1:0] ADDR_MEM_SELECT = 12'h800;
  localparam logic [APB_ADDR_W-1:0] ADDR_MEM_ADDR = 12'h804;
  localparam logic [APB_ADDR_W-1:0] ADDR_MEM_DATA = 12'h808;

  localparam logic [6:0] PAGE_DESC = 7'h01;  // 0x020 to 0x03C
  localparam logic [3:0] PAGE_CFG = 4'h1;  // 0x100 to 0x150
  localparam logic [4:0] PAGE_RING = 5'h04;  // 0x200 to 0x27C
  localparam logic [3:0] PAGE_TONE_STAGE = 4'h4;
  localparam logic [3:0] PAGE_TONE_ACTIVE = 4'h6;

  localparam int unsigned CFG_REGS = 21;
  localparam int unsigned RING_BASE = 0;
  localparam int unsigned RING_SIZE = 1;
  localparam int unsigned RING_HEAD = 2;
  localparam int unsigned RING_TAIL = 3;
  localparam int unsigned RING_MIN_SIZE = 4;

  localparam logic [31:0] ID_VALUE = 32'h4C52_5641;
  localparam logic [7:0] VERSION = 8'd1;
  localparam int unsigned IRQ_BITS = 5;

  // CONFIGURATION RESET VALUES
  localparam logic [MANT_W-1:0] CLAMP_MANT_RESET = 24'd1;
  localparam logic [3:0] SG_TAPS_MIN = 4'd2;
  localparam logic [3:0] SG_TAPS_MAX = 4'd7;
  localparam logic [COEF_W-1:0] SG_C1_RESET = 16'd3277;  // 0.1 in Q1.15
  localparam logic [COEF_W-1:0] SG_C2_RESET = 16'd6554;  // 0.2 in Q1.15
  localparam logic [15:0] BUS_TIMEOUT_RESET = 16'h1000;
  localparam logic [15:0] RINGDOWN_RESET = 16'd256;
  localparam logic THRESH_MODE_RESET = 1'b1;  // thresholds from the noise level
  localparam logic [FREQ_W-1:0] MIN_SPACING_RESET = 32'h0100_0000;  // 1/256 of the sample rate
  localparam logic [31:0] FIT_RESIDUAL_RESET = 32'h000C_CCCD;  // 0.05 with 24 fraction bits

  // ACCESS PHASES
  logic setup_phase;
  logic access_phase;

  assign pready       = rst_n;
  assign setup_phase  = psel && !penable;
  assign access_phase = psel && penable && pready;

  // DECODE
  logic              addr_aligned;
  logic              page_desc;
  logic              page_cfg;
  logic              page_ring;
  logic              page_tone_stage;
  logic              page_tone_active;
  logic [       2:0] desc_index;
  logic [       5:0] cfg_index;
  logic [       1:0] ring_index;
  logic [       2:0] ring_field;
  logic [SLOT_W-1:0] tone_slot;
  logic [       1:0] tone_field;
  logic              slot_in_build;
  logic              ring_is_register;
  logic              addr_mapped;
  logic              addr_read_only;
  logic              write_allowed;
  logic              ring_size_refused;

  assign addr_aligned     = (paddr[1:0] == 2'b00);
  assign page_desc        = (paddr[11:5] == PAGE_DESC);
  assign page_cfg         = (paddr[11:8] == PAGE_CFG);
  assign page_ring        = (paddr[11:7] == PAGE_RING);
  assign page_tone_stage  = (paddr[11:8] == PAGE_TONE_STAGE);
  assign page_tone_active = (paddr[11:8] == PAGE_TONE_ACTIVE);
  assign desc_index       = paddr[4:2];
  assign cfg_index        = paddr[7:2];
  assign ring_index       = paddr[6:5];
  assign ring_field       = paddr[4:2];
  assign tone_slot        = paddr[7:4];
  assign tone_field       = paddr[3:2];
  assign slot_in_build    = (32'(tone_slot) < NUM_SLOTS);
  assign ring_is_register = page_ring && (32'(ring_index) < NUM_RINGS) &&
      (!ring_field[2] || (ring_field[1:0] == 2'b00));

  always_comb begin
    addr_mapped    = 1'b0;
    addr_read_only = 1'b0;
    if (addr_aligned) begin
      if (page_desc) begin
        addr_mapped = 1'b1;
      end else if (page_cfg) begin
        addr_mapped = (32'(cfg_index) < CFG_REGS);
      end else if (ring_is_register) begin
        addr_mapped    = 1'b1;
        addr_read_only = (32'(ring_field) == RING_HEAD) || (32'(ring_field) == RING_MIN_SIZE);
      end else if (page_tone_stage) begin
        addr_mapped = slot_in_build;
      end else if (page_tone_active) begin
        addr_mapped    = slot_in_build;
        addr_read_only = 1'b1;
      end else begin
        case (paddr)
          ADDR_CMD, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_PUSH, ADDR_TONE_COMMIT,
          ADDR_MEM_SELECT, ADDR_MEM_ADDR, ADDR_MEM_DATA: begin
            addr_mapped = 1'b1;
          end
          ADDR_ID, ADDR_BUILD, ADDR_STATUS, ADDR_SWEEP_RUN, ADDR_SWEEP_ABORT,
          ADDR_SWEEP_FAIL_ADDR, ADDR_PULSE_RUN, ADDR_PULSE_ABORT, ADDR_PULSE_FAIL_ADDR,
          ADDR_SHOT_DROPS, ADDR_CAND_DROPS, ADDR_TONE_PENDING: begin
            addr_mapped    = 1'b1;
            addr_read_only = 1'b1;
          end
          default: begin
            addr_mapped = 1'b0;
          end
        endcase
      end
    end
  end

  // REQUEST REGISTERS
  // APB holds the request stable from the setup cycle through the access
  // cycle, so the decode registered in every cycle is the setup cycle's decode
  // in the access cycle. Only the queue and side state can change in between,
  // and those terms stay in the access cycle.
  typedef struct packed {
    logic desc;
    logic cfg;
    logic ring;
    logic tone_stage;
    logic tone_commit;
    logic push;
    logic irq_status;
    logic irq_enable;
    logic mem_select;
    logic mem_addr;
    logic mem_data;
  } write_target_t;

  write_target_t        target_next;
  write_target_t        target;
  write_target_t        write_enable;
  logic                 refused_next;
  logic                 ring_config_next;
  logic          [ 2:0] cmd_next;
  logic                 request_refused;  // refused whatever the state
  logic                 request_ring_config;  // write to a ring's BASE or SIZE
  logic          [ 5:0] request_word;
  logic          [ 2:0] request_cmd;
  logic          [31:0] strobe_mask;

  assign write_allowed = pwrite && addr_mapped && !addr_read_only && !ring_size_refused;
  assign refused_next = !addr_mapped || (pwrite && (addr_read_only || ring_size_refused));
  assign ring_config_next = write_allowed && ring_is_register &&
      ((32'(ring_field) == RING_BASE) || (32'(ring_field) == RING_SIZE));
  assign cmd_next = (write_allowed && (paddr == ADDR_CMD)) ? (pwdata[2:0] & strobe_mask[2:0]) : 3'b0;

  always_comb begin
    target_next.desc        = write_allowed && page_desc;
    target_next.cfg         = write_allowed && page_cfg;
    target_next.ring        = write_allowed && ring_is_register;
    target_next.tone_stage  = write_allowed && page_tone_stage;
    target_next.tone_commit = write_allowed && (paddr == ADDR_TONE_COMMIT);
    target_next.push        = write_allowed && (paddr == ADDR_PUSH);
    target_next.irq_status  = write_allowed && (paddr == ADDR_IRQ_STATUS);
    target_next.irq_enable  = write_allowed && (paddr == ADDR_IRQ_ENABLE);
    target_next.mem_select  = write_allowed && (paddr == ADDR_MEM_SELECT);
    target_next.mem_addr    = write_allowed && (paddr == ADDR_MEM_ADDR);
    target_next.mem_data    = write_allowed && (paddr == ADDR_MEM_DATA);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target              <= '0;
      request_refused     <= 1'b0;
      request_ring_config <= 1'b0;
      request_word        <= '0;
      request_cmd         <= '0;
    end else begin
      target              <= target_next;
      request_refused     <= refused_next;
      request_ring_config <= ring_config_next;
      request_word        <= paddr[7:2];
      request_cmd         <= cmd_next;
    end
  end

  // Fields of the registered word address
  logic [       2:0] write_desc_index;
  logic [       5:0] write_cfg_index;
  logic [       1:0] write_ring_index;
  logic [       2:0] write_ring_field;
  logic [SLOT_W-1:0] write_tone_slot;
  logic [       1:0] write_tone_field;

  assign write_desc_index = request_word[2:0];
  assign write_cfg_index  = request_word;
  assign write_ring_index = request_word[4:3];
  assign write_ring_field = request_word[2:0];
  assign write_tone_slot  = request_word[5:2];
  assign write_tone_field = request_word[1:0];

  // ERROR RESPONSE
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic                     queue_full;
  logic [              1:0] head_waiting;
  logic [              3:0] ring_side_busy;
  logic                     mem_side_busy;
  logic                     push_refused;
  logic                     ring_config_blocked;
  logic                     mem_load_blocked;

  assign ring_side_busy[RING_TRACE] = sweep_job.active || head_waiting[SIDE_SWEEP];
  assign ring_side_busy[RING_REPORT] = sweep_job.active || head_waiting[SIDE_SWEEP];
  assign ring_side_busy[RING_READOUT] = pulse_job.active || head_waiting[SIDE_PULSE];
  assign ring_side_busy[3] = 1'b0;

  assign push_refused = target.push && queue_full;
  assign ring_config_blocked = request_ring_config && ring_side_busy[write_ring_index];
  assign mem_load_blocked = target.mem_data && mem_side_busy;

  assign pslverr = access_phase &&
      (request_refused || push_refused || ring_config_blocked || mem_load_blocked);

  // Only these three targets have a live refusal, so the other enables do
  // not wait on the queue or side state.
  always_comb begin
    write_enable          = access_phase ? target : '0;
    write_enable.push     = write_enable.push && !queue_full;
    write_enable.ring     = write_enable.ring && !ring_config_blocked;
    write_enable.mem_data = write_enable.mem_data && !mem_side_busy;
  end

  // STROBES
  always_comb begin
    for (int b = 0; b < 4; b++) begin
      strobe_mask[8*b+:8] = {8{pstrb[b]}};
    end
  end

  function automatic logic [31:0] merge_bytes(logic [31:0] old_value, logic [31:0] new_value,
                                              logic [31:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // COMMANDS
  logic [2:0] cmd_bits;
  logic       write_push;

  assign cmd_bits   = access_phase ? request_cmd : 3'b0;
  assign write_push = write_enable.push;

  // DESCRIPTOR STAGING
  logic [DESC_WORDS-1:0][31:0] desc_stage;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_stage <= '0;
    end else if (write_enable.desc) begin
      desc_stage[write_desc_index] <=
          merge_bytes(desc_stage[write_desc_index], pwdata, strobe_mask);
    end
  end

  // CONFIGURATION
  cfg_t        cfg;
  logic [31:0] cfg_word;
  logic [31:0] cfg_new;
  logic [ 3:0] taps_new;

  always_comb begin
    case (cfg_index)
      6'd0: cfg_word = {8'b0, cfg.delay};
      6'd1: cfg_word = {cfg.clamp_exp, cfg.clamp_mant};
      6'd2: cfg_word = {24'b0, cfg.mag_shift};
      6'd3: cfg_word = {28'b0, cfg.sg_half_taps};
      6'd4: cfg_word = {cfg.sg_coef[1], cfg.sg_coef[0]};
      6'd5: cfg_word = {cfg.sg_coef[3], cfg.sg_coef[2]};
      6'd6: cfg_word = {cfg.sg_coef[5], cfg.sg_coef[4]};
      6'd7: cfg_word = {16'b0, cfg.sg_coef[6]};
      6'd8: cfg_word = cfg.hysteresis;
      6'd9: cfg_word = cfg.prominence;
      6'd10: cfg_word = cfg.tolerance;
      6'd11: cfg_word = cfg.min_spacing;
      6'd12: cfg_word = cfg.retune_threshold;
      6'd13: cfg_word = cfg.capture_range;
      6'd14: cfg_word = {16'b0, cfg.bus_timeout};
      6'd15: cfg_word = {16'b0, cfg.ringdown};
      6'd16: cfg_word = {31'b0, cfg.thresh_mode};
      6'd17: cfg_word = {16'b0, cfg.hyst_mult};
      6'd18: cfg_word = {16'b0, cfg.prom_mult};
      6'd19: cfg_word = cfg.lo_freq;
      6'd20: cfg_word = cfg.fit_residual_limit;
      default: cfg_word = '0;
    endcase
  end

  // Merged a cycle ahead, like the decode, off the access cycle's path
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_new <= '0;
    end else begin
      cfg_new <= merge_bytes(cfg_word, pwdata, strobe_mask);
    end
  end

  always_comb begin
    if (cfg_new[3:0] < SG_TAPS_MIN) begin
      taps_new = SG_TAPS_MIN;
    end else if (cfg_new[3:0] > SG_TAPS_MAX) begin
      taps_new = SG_TAPS_MAX;
    end else begin
      taps_new = cfg_new[3:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg                    <= '0;
      cfg.clamp_mant         <= CLAMP_MANT_RESET;
      cfg.sg_half_taps       <= SG_TAPS_MIN;
      cfg.sg_coef[0]         <= SG_C1_RESET;
      cfg.sg_coef[1]         <= SG_C2_RESET;
      cfg.bus_timeout        <= BUS_TIMEOUT_RESET;
      cfg.ringdown           <= RINGDOWN_RESET;
      cfg.hyst_mult          <= HYST_MULT_RESET;
      cfg.prom_mult          <= PROM_MULT_RESET;
      cfg.thresh_mode        <= THRESH_MODE_RESET;
      cfg.min_spacing        <= MIN_SPACING_RESET;
      cfg.fit_residual_limit <= FIT_RESIDUAL_RESET;
    end else if (write_enable.cfg) begin
      case (write_cfg_index)
        6'd0: cfg.delay <= cfg_new[23:0];
        6'd1: {cfg.clamp_exp, cfg.clamp_mant} <= cfg_new;
        6'd2: cfg.mag_shift <= cfg_new[7:0];
        6'd3: cfg.sg_half_taps <= taps_new;
        6'd4: {cfg.sg_coef[1], cfg.sg_coef[0]} <= cfg_new;
        6'd5: {cfg.sg_coef[3], cfg.sg_coef[2]} <= cfg_new;
        6'd6: {cfg.sg_coef[5], cfg.sg_coef[4]} <= cfg_new;
        6'd7: cfg.sg_coef[6] <= cfg_new[15:0];
        6'd8: cfg.hysteresis <= cfg_new;
        6'd9: cfg.prominence <= cfg_new;
        6'd10: cfg.tolerance <= cfg_new;
        6'd11: cfg.min_spacing <= cfg_new;
        6'd12: cfg.retune_threshold <= cfg_new;
        6'd13: cfg.capture_range <= cfg_new;
        6'd14: cfg.bus_timeout <= cfg_new[15:0];
        6'd15: cfg.ringdown <= cfg_new[15:0];
        6'd16: cfg.thresh_mode <= cfg_new[0];
        6'd17: cfg.hyst_mult <= cfg_new[15:0];
        6'd18: cfg.prom_mult <= cfg_new[15:0];
        6'd19: cfg.lo_freq <= cfg_new;
        6'd20: cfg.fit_residual_limit <= cfg_new;
        default: ;
      endcase
    end
  end

  assign dma_csr.bus_timeout = cfg.bus_timeout;

  // JOB QUEUE
  lr_job_queue u_job_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push        (write_push),
      .push_desc   (desc_raw_t'(desc_stage)),
      .flush       (cmd_bits[2]),
      .sweep_abort (cmd_bits[0]),
      .pulse_abort (cmd_bits[1]),
      .cfg         (cfg),
      .count       (queue_count),
      .full        (queue_full),
      .head_waiting(head_waiting),
      .sweep_job   (sweep_job),
      .pulse_job   (pulse_job)
  );

  // SIDE STATUS
  logic [1:0][31:0] run_word;
  logic [1:0][31:0] abort_word;
  logic [1:0][31:0] fail_addr;
  logic [1:0]       done_event;
  logic [1:0]       abnormal_event;

  lr_side_status u_sweep_status (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (sweep_job.start),
      .active        (sweep_job.active),
      .tag           (sweep_job.desc.tag),
      .irq_on_done   (sweep_job.desc.irq_on_done),
      .done          (sweep_job.done),
      .status        (sweep_job.status),
      .axi_error     (err_events.axi_error[SIDE_SWEEP]),
      .axi_resp      (err_events.axi_resp[SIDE_SWEEP]),
      .axi_addr      (err_events.axi_addr[SIDE_SWEEP]),
      .run_word      (run_word[SIDE_SWEEP]),
      .abort_word    (abort_word[SIDE_SWEEP]),
      .fail_addr     (fail_addr[SIDE_SWEEP]),
      .done_event    (done_event[SIDE_SWEEP]),
      .abnormal_event(abnormal_event[SIDE_SWEEP])
  );

  lr_side_status u_pulse_status (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (pulse_job.start),
      .active        (pulse_job.active),
      .tag           (pulse_job.desc.tag),
      .irq_on_done   (pulse_job.desc.irq_on_done),
      .done          (pulse_job.done),
      .status        (pulse_job.status),
      .axi_error     (err_events.axi_error[SIDE_PULSE]),
      .axi_resp      (err_events.axi_resp[SIDE_PULSE]),
      .axi_addr      (err_events.axi_addr[SIDE_PULSE]),
      .run_word      (run_word[SIDE_PULSE]),
      .abort_word    (abort_word[SIDE_PULSE]),
      .fail_addr     (fail_addr[SIDE_PULSE]),
      .done_event    (done_event[SIDE_PULSE]),
      .abnormal_event(abnormal_event[SIDE_PULSE])
  );

  // INTERRUPTS
  logic [IRQ_BITS-1:0] irq_status;
  logic [IRQ_BITS-1:0] irq_enable;
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_clear;
  logic                bus_fault_seen;

  assign irq_set = {
    dma_csr.bus_fault && !bus_fault_seen,
    abnormal_event[SIDE_PULSE],
    abnormal_event[SIDE_SWEEP],
    done_event[SIDE_PULSE],
    done_event[SIDE_SWEEP]
  };
  assign irq_clear = write_enable.irq_status ?
      (pwdata[IRQ_BITS-1:0] & strobe_mask[IRQ_BITS-1:0]) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status     <= '0;
      irq_enable     <= '0;
      bus_fault_seen <= 1'b0;
      irq            <= 1'b0;
    end else begin
      irq_status     <= (irq_status & ~irq_clear) | irq_set;
      bus_fault_seen <= dma_csr.bus_fault;
      irq            <= |(irq_status & irq_enable);
      if (write_enable.irq_enable) begin
        irq_enable <= IRQ_BITS'(merge_bytes(32'(irq_enable), pwdata, strobe_mask));
      end
    end
  end

  // RINGS
  logic [NUM_RINGS-1:0][AXI_ADDR_W-1:0] ring_base;
  logic [NUM_RINGS-1:0][          23:0] ring_size;
  logic [NUM_RINGS-1:0][          23:0] ring_tail;
  logic [NUM_RINGS-1:0]                 ring_init;

  // Views padded to four entries, so index 3 (SHOT_DROPS) stays in range
  logic [          3:0][AXI_ADDR_W-1:0] base_view;
  logic [          3:0][          23:0] size_view;
  logic [          3:0][          23:0] head_view;
  logic [          3:0][          23:0] tail_view;

  logic [          3:0][          23:0] min_view;
  logic [          3:0][          23:0] size_merged;

  assign base_view = {32'b0, ring_base};
  assign size_view = {24'b0, ring_size};
  assign head_view = {24'b0, dma_csr.ring_head};
  assign tail_view = {24'b0, ring_tail};

  // MINIMUM SIZE
  // A size below twice the longest record could leave a record waiting for
  // good in an empty ring, so such a write is refused.
  always_comb begin
    for (int r = 0; r < 4; r++) begin
      min_view[r] = (r < NUM_RINGS) ? ring_min_size(r, NUM_SLOTS) : '0;
      size_merged[r] = 24'(merge_bytes(32'(size_view[r]), pwdata, strobe_mask) & 32'h00FF_FFF8);
    end
  end

  assign ring_size_refused = ring_is_register && (32'(ring_field) == RING_SIZE) &&
      (size_merged[ring_index] < min_view[ring_index]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_base <= '0;
      ring_size <= '0;
      ring_tail <= '0;
      ring_init <= '0;
    end else begin
      ring_init <= '0;
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (write_enable.ring && (32'(write_ring_index) == r)) begin
          case (32'(write_ring_field))
            RING_BASE: begin
              ring_base[r] <= merge_bytes(ring_base[r], pwdata, strobe_mask) & ~32'h7;
              ring_init[r] <= 1'b1;
            end
            RING_SIZE: begin
              ring_size[r] <= size_merged[r];
              ring_init[r] <= 1'b1;
            end
            RING_TAIL: begin
              ring_tail[r] <=
                  24'(merge_bytes(32'(ring_tail[r]), pwdata, strobe_mask) & 32'h00FF_FFF8);
            end
            default: ;
          endcase
        end
      end
    end
  end

  assign dma_csr.ring_base = ring_base;
  assign dma_csr.ring_size = ring_size;
  assign dma_csr.ring_tail = ring_tail;
  assign dma_csr.ring_init = ring_init;

  // TONE TABLE
  tone_entry_t [NUM_SLOTS-1:0] tone_stage;
  logic        [NUM_SLOTS-1:0] tone_commit_mask;

  assign tone_commit_mask = pwdata[NUM_SLOTS-1:0] & strobe_mask[NUM_SLOTS-1:0];

  lr_tone_table #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_tone_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .stage_write     (write_enable.tone_stage),
      .stage_slot      (write_tone_slot),
      .stage_field     (write_tone_field),
      .stage_wdata     (pwdata),
      .stage_wstrb     (pstrb),
      .host_commit     (write_enable.tone_commit),
      .host_commit_mask(tone_commit_mask),
      .stage           (tone_stage),
      .tone_table      (tone_table),
      .pulse_state     (pulse_state)
  );

  function automatic logic [31:0] tone_field_word(tone_entry_t entry, logic [1:0] field);
    case (field)
      2'd0: return entry.freq;
      2'd1: return {16'b0, entry.amp};
      2'd2: return {16'b0, entry.angle};
      default: return entry.threshold;
    endcase
  endfunction

  // PULSE-SIDE MEMORY PORT
  localparam logic [1:0] MEM_DESIGN_LIST = 2'd3;

  logic [ 1:0] mem_select;
  logic [15:0] mem_addr;

  // The design list belongs to the sweep side, the other memories to the
  // pulse side. A dispatch in the access cycle counts as busy, because the
  // job's first read could meet the write.
  assign mem_side_busy = (mem_select == MEM_DESIGN_LIST) ?
      (sweep_job.active || head_waiting[SIDE_SWEEP]) :
      (pulse_job.active || head_waiting[SIDE_PULSE]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_select     <= '0;
      mem_addr       <= '0;
      host_mem_wr    <= 1'b0;
      host_mem_sel   <= '0;
      host_mem_addr  <= '0;
      host_mem_wdata <= '0;
    end else begin
      host_mem_wr <= 1'b0;
      if (write_enable.mem_select) begin
        mem_select <= 2'(merge_bytes(32'(mem_select), pwdata, strobe_mask));
      end
      if (write_enable.mem_addr) begin
        mem_addr <= 16'(merge_bytes(32'(mem_addr), pwdata, strobe_mask));
      end
      if (write_enable.mem_data) begin
        host_mem_wr    <= 1'b1;
        host_mem_sel   <= mem_select;
        host_mem_addr  <= mem_addr;
        host_mem_wdata <= pwdata & strobe_mask;
        mem_addr       <= mem_addr + 16'd1;
      end
    end
  end

  // READ DATA
  logic [31:0] read_value;
  logic [15:0] cand_drops;
  logic [31:0] build_word;
  logic [31:0] status_word;
  logic [31:0] pending_word;

  assign build_word = {VERSION, 8'(QUEUE_DEPTH), 8'(LANES), 8'(NUM_SLOTS)};
  assign status_word = {
    20'b0, queue_full, dma_csr.bus_fault, pulse_job.active, sweep_job.active, 3'b0, queue_count
  };
  assign pending_word = 32'(tone_table.pending);

  always_comb begin
    read_value = '0;
    if (addr_mapped) begin
      if (page_desc) begin
        read_value = desc_stage[desc_index];
      end else if (page_cfg) begin
        read_value = cfg_word;
      end else if (ring_is_register) begin
        case (32'(ring_field))
          RING_BASE: read_value = base_view[ring_index];
          RING_SIZE: read_value = 32'(size_view[ring_index]);
          RING_HEAD: read_value = 32'(head_view[ring_index]);
          RING_TAIL: read_value = 32'(tail_view[ring_index]);
          default:   read_value = 32'(min_view[ring_index]);
        endcase
      end else if (page_tone_stage) begin
        read_value = tone_field_word(tone_stage[tone_slot[$clog2(NUM_SLOTS)-1:0]], tone_field);
      end else if (page_tone_active) begin
        read_value =
            tone_field_word(tone_table.active[tone_slot[$clog2(NUM_SLOTS)-1:0]], tone_field);
      end else begin
        case (paddr)
          ADDR_ID:              read_value = ID_VALUE;
          ADDR_BUILD:           read_value = build_word;
          ADDR_STATUS:          read_value = status_word;
          ADDR_IRQ_STATUS:      read_value = 32'(irq_status);
          ADDR_IRQ_ENABLE:      read_value = 32'(irq_enable);
          ADDR_SWEEP_RUN:       read_value = run_word[SIDE_SWEEP];
          ADDR_SWEEP_ABORT:     read_value = abort_word[SIDE_SWEEP];
          ADDR_SWEEP_FAIL_ADDR: read_value = fail_addr[SIDE_SWEEP];
          ADDR_PULSE_RUN:       read_value = run_word[SIDE_PULSE];
          ADDR_PULSE_ABORT:     read_value = abort_word[SIDE_PULSE];
          ADDR_PULSE_FAIL_ADDR: read_value = fail_addr[SIDE_PULSE];
          ADDR_SHOT_DROPS:      read_value = dma_csr.shot_drops;
          ADDR_CAND_DROPS:      read_value = 32'(cand_drops);
          ADDR_TONE_PENDING:    read_value = pending_word;
          ADDR_MEM_SELECT:      read_value = 32'(mem_select);
          ADDR_MEM_ADDR:        read_value = 32'(mem_addr);
          default:              read_value = '0;
        endcase
      end
    end
  end

  // CANDIDATES DROPPED BY THE KEEP RULE
  always_ff @(posedge clk) begin
    if (!rst_n || sweep_job.start) begin
      cand_drops <= '0;
    end else if (err_events.cand_overflow && cand_drops != '1) begin
      cand_drops <= cand_drops + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prdata <= '0;
    end else if (setup_phase && !pwrite) begin
      prdata <= read_value;
    end
  end

  // UNUSED INPUTS
  logic unused_inputs;
  assign unused_inputs = ^{pprot, dma_csr.ring_idle, err_events.bus_fault,
                           err_events.fifo_overflow};

endmodule
