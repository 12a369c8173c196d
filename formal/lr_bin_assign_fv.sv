// Formal harness of the bin assigner: no tone slot is committed twice in one job.
module lr_bin_assign_fv
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 4,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned GOAL = 0,  // 1: two slots committed in one job, 2: a commit late after a halt
    parameter bit INVARIANTS = 1'b1  // the induction invariants, off for a search
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        start,
    input logic                        halt,
    input logic        [NUM_SLOTS-1:0] slot_mask,
    input logic        [          6:0] expected,
    input logic                        use_design,
    input logic                        comb,
    input logic        [ POINTS_W-1:0] points,
    input logic        [   FREQ_W-1:0] sweep_start,
    input logic        [   FREQ_W-1:0] tolerance,
    input logic        [   FREQ_W-1:0] min_spacing,
    input logic                        cands_valid,
    input logic                        cands_ready,
    input cand_t                       cands_data,
    input logic                        chain_done,
    input logic                        host_mem_wr,
    input logic        [          1:0] host_mem_sel,
    input logic        [         15:0] host_mem_addr,
    input logic        [         31:0] host_mem_wdata,
    input logic                        window_ready,
    input tone_entry_t [NUM_SLOTS-1:0] tone_active
);

  // The step is a power of two and the delay zero, so that the two
  // multipliers reduce to wiring. Neither takes part in slot choice beyond
  // the order of the candidates.
  localparam logic [FREQ_W-1:0] STEP = 32'h0000_0100;
  localparam int unsigned END_GUARD = 16;

  // RESET SEQUENCE
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) begin
      assume (!rst_n);
    end
  end

  // JOB DISCIPLINE
  // As in the block, a job starts only after the previous one has ended. A
  // halted job ends once END_GUARD cycles have passed since its halt and the
  // unit reports idle, and any other job at assign_done. The guard counts
  // down from END_GUARD and rests at 1 while a halted job waits for idle.
  logic       active;
  logic [4:0] guard;
  logic       assign_done;
  logic       idle;
  logic       idle_seen;  // idle since the start of the job
  logic       late;  // more than END_GUARD cycles since the halt

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      guard  <= '0;
    end else if (start) begin
      active <= 1'b1;
      guard  <= '0;
    end else if (halt) begin
      guard <= 5'(END_GUARD);
    end else if (guard > 5'd1) begin
      guard <= guard - 1'b1;
    end else if ((guard == 5'd1 && idle) || (guard == '0 && assign_done)) begin
      guard  <= '0;
      active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      idle_seen <= 1'b0;
      late      <= 1'b0;
    end else begin
      idle_seen <= idle_seen || idle;
      late      <= late || guard == 5'd1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!start || !active);
      assume (!halt || (active && guard == '0 && !start));
    end
  end

  // HELD DESCRIPTOR
  // The descriptor and configuration are taken at the start and held to the
  // end of the job, as the dispatcher does.
  logic [NUM_SLOTS-1:0] held_mask;
  logic [          6:0] held_expected;
  logic                 held_use_design;
  logic                 held_comb;
  logic [ POINTS_W-1:0] held_points;
  logic [   FREQ_W-1:0] held_start;
  logic [   FREQ_W-1:0] held_tolerance;
  logic [   FREQ_W-1:0] held_min_spacing;
  logic [NUM_SLOTS-1:0] job_mask;

  always_ff @(posedge clk) begin
    if (start) begin
      held_mask        <= slot_mask;
      held_expected    <= expected;
      held_use_design  <= use_design;
      held_comb        <= comb;
      held_points      <= points;
      held_start       <= sweep_start;
      held_tolerance   <= tolerance;
      held_min_spacing <= min_spacing;
    end
  end

  assign job_mask = start ? slot_mask : held_mask;

  // UNIT
  lr_job_if job ();
  lr_stream_if #(.T(cand_t)) cands ();
  lr_stream_if #(.T(rec_beat_t)) records ();
  lr_window_if windows ();
  lr_tone_table_if #(.NUM_SLOTS(NUM_SLOTS)) tone_table ();

  always_comb begin
    job.start                = start;
    job.active               = active;
    job.halt                 = halt;
    job.abort                = 1'b0;
    job.done                 = 1'b0;
    job.status               = DONE_OK;
    job.desc                 = '0;
    job.desc.kind            = JOB_SEARCH;
    job.desc.comb            = start ? comb : held_comb;
    job.desc.slot_mask       = MAX_SLOTS'(job_mask);
    job.desc.points          = start ? points : held_points;
    job.desc.start           = start ? sweep_start : held_start;
    job.desc.step            = STEP;
    job.desc.expected_count  = start ? expected : held_expected;
    job.desc.use_design_list = start ? use_design : held_use_design;
    job.cfg                  = '0;
    job.cfg.tolerance        = start ? tolerance : held_tolerance;
    job.cfg.min_spacing      = start ? min_spacing : held_min_spacing;
  end

  assign cands.valid        = cands_valid;
  assign cands.ready        = cands_ready;
  assign cands.data         = cands_data;
  assign records.ready      = 1'b1;
  assign windows.ready      = window_ready;
  assign windows.windows_on = 1'b0;
  assign tone_table.active  = tone_active;
  assign tone_table.pending = '0;

  lr_bin_assign #(
      .NUM_SLOTS(NUM_SLOTS),
      .DEPTH    (DEPTH)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .job           (job.unit),
      .cands         (cands.monitor),
      .chain_done    (chain_done),
      .host_mem_wr   (host_mem_wr),
      .host_mem_sel  (host_mem_sel),
      .host_mem_addr (host_mem_addr),
      .host_mem_wdata(host_mem_wdata),
      .windows       (windows.requester),
      .tone_table    (tone_table.writer),
      .records       (records.source),
      .assign_done   (assign_done),
      .idle          (idle)
  );

  // SLOTS COMMITTED IN THE JOB
  localparam int unsigned SLOT_INDEX_W = $clog2(NUM_SLOTS);

  logic [NUM_SLOTS-1:0] committed;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      committed <= '0;
    end else if (tone_table.commit) begin
      committed[tone_table.commit_slot[SLOT_INDEX_W-1:0]] <= 1'b1;
    end
  end

  // A reachability goal shows that the proof is not vacuous.
  if (GOAL == 1) begin : g_reach_two
    always_comb begin
      if (rst_n && !first_cycle) begin
        assert (!(tone_table.commit && committed != '0));
      end
    end
  end else if (GOAL == 2) begin : g_reach_late
    always_comb begin
      if (rst_n && !first_cycle) begin
        assert (!(tone_table.commit && late));
      end
    end
  end else begin : g_prove
    always_comb begin
      if (rst_n && !first_cycle) begin
        assert (!(tone_table.commit && committed[tone_table.commit_slot[SLOT_INDEX_W-1:0]]));
        assert (!tone_table.commit || {1'b0, tone_table.commit_slot} < (SLOT_W + 1)'(NUM_SLOTS));
        assert (!tone_table.commit || job_mask[tone_table.commit_slot[SLOT_INDEX_W-1:0]]);
        assert (!(u_dut.walking && u_dut.item_assigns &&
                  u_dut.slot_used[u_dut.slot_next[SLOT_INDEX_W-1:0]]));

        // nothing lands after the end
        assert (!tone_table.commit || (active && !idle && !idle_seen));
      end
    end
  end

  // INDUCTION INVARIANTS
  // How the walk, the commit sequence and its pipeline stand to the slots
  // committed so far. With them the properties hold by induction of depth 1.
  localparam int unsigned STAGES = 5;  // valid stages of the commit pipeline
  localparam logic [3:0] S_IDLE = 4'd0, S_COLLECT = 4'd1, S_MATCH = 4'd2, S_PLAN = 4'd3,
      S_WALK = 4'd4, S_SEND = 4'd5, S_COMMIT = 4'd6, S_FINISH = 4'd7;

  logic [3:0] unit_state;
  logic [SLOT_W:0] commit_walk;
  logic [NUM_SLOTS-1:0] used;
  logic [NUM_SLOTS-1:0] left;
  logic [STAGES-1:0] stage_valid;
  logic [SLOT_W-1:0] stage_slot[STAGES];
  logic [SLOT_W-1:0] port_slot;
  logic port_commit;
  logic halted;

  assign unit_state = 4'(u_dut.state);
  assign commit_walk = u_dut.commit_slot;
  assign used = u_dut.slot_used;
  assign left = u_dut.slots_left;
  assign stage_valid = u_dut.u_commit.valid;
  assign port_slot = tone_table.commit_slot;
  assign port_commit = tone_table.commit;
  assign halted = u_dut.halted;

  always_comb begin
    for (int stage = 0; stage < STAGES; stage++) begin
      stage_slot[stage] = u_dut.u_commit.slot[stage];
    end
  end

  if (GOAL == 0 && INVARIANTS) begin : g_invariants
    always_comb begin
      if (rst_n && !first_cycle) begin
        // idle unit between jobs
        if (!active || assign_done) begin
          assert (unit_state == S_IDLE && !halted);
        end
        assert (guard == '0 || active);
        assert (guard == '0 || halted || unit_state == S_IDLE);
        assert (guard <= 5'(END_GUARD));

        // pipeline busy only in the commit sequence
        if (unit_state != S_COMMIT) begin
          assert (stage_valid == '0 && !port_commit);
        end

        // a halted commit sequence runs on until idle
        if (halted) begin
          assert (unit_state == S_COMMIT || unit_state == S_FINISH);
          assert (guard != '0);
        end
        if (idle || idle_seen) begin
          assert (unit_state == S_IDLE);
        end
        if (unit_state == S_IDLE) begin
          assert (!halted);
        end

        // before the walk: nothing used or committed
        if (unit_state == S_COLLECT || unit_state == S_MATCH || unit_state == S_PLAN) begin
          assert (used == '0 && committed == '0);
        end
        if (unit_state == S_MATCH || unit_state == S_PLAN) begin
          assert ((left & ~held_mask) == '0);
        end

        // the walk: used slots taken off the free ones, all inside the mask
        if (unit_state == S_WALK || unit_state == S_SEND) begin
          assert ((used & left) == '0);
          assert (((used | left) & ~held_mask) == '0);
          assert (committed == '0);
        end

        // the commit sequence walks the used slots upwards
        if (unit_state == S_COMMIT) begin
          assert ((used & ~held_mask) == '0);
          assert (commit_walk <= (SLOT_W + 1)'(NUM_SLOTS));
          for (int slot = 0; slot < NUM_SLOTS; slot++) begin
            if (committed[slot]) begin
              assert ((SLOT_W + 1)'(slot) < commit_walk);
            end
          end
          for (int stage = 0; stage < STAGES; stage++) begin
            if (stage_valid[stage]) begin
              assert ({1'b0, stage_slot[stage]} < commit_walk);
              assert (used[stage_slot[stage][SLOT_INDEX_W-1:0]]);
              assert (!committed[stage_slot[stage][SLOT_INDEX_W-1:0]]);
              for (int slot = 0; slot < NUM_SLOTS; slot++) begin
                if (committed[slot]) begin
                  assert (stage_slot[stage] > SLOT_W'(slot));
                end
              end
              for (int older = stage + 1; older < STAGES; older++) begin
                if (stage_valid[older]) begin
                  assert (stage_slot[stage] > stage_slot[older]);
                end
              end
              if (port_commit) begin
                assert (stage_slot[stage] > port_slot);
              end
            end
          end
          if (port_commit) begin
            assert ({1'b0, port_slot} < commit_walk);
            assert (used[port_slot[SLOT_INDEX_W-1:0]]);
          end
        end
      end
    end
  end

endmodule
