// Matches a search's candidates to the expected resonators, assigns tone slots and commits their entries.
module lr_bin_assign
  import lr_pkg::*;
  import lr_assign_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16,
    parameter int unsigned DEPTH = LIST_DEPTH
) (
    input  logic                          clk,
    input  logic                          rst_n,
           lr_job_if.unit                 job,
           lr_stream_if.monitor           cands,
    input  logic                          chain_done,
    input  logic                          host_mem_wr,
    input  logic                   [ 1:0] host_mem_sel,
    input  logic                   [15:0] host_mem_addr,
    input  logic                   [31:0] host_mem_wdata,
           lr_window_if.requester         windows,
           lr_tone_table_if.writer        tone_table,
           lr_stream_if.source            records,
    output logic                          assign_done,
    output logic                          cand_drop,
    output logic                          idle
);

  localparam int unsigned IDX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned SLOT_INDEX_W = $clog2(NUM_SLOTS);
  localparam logic [1:0] MEM_DESIGN_LIST = 2'd3;
  localparam int unsigned WIDTH_W = 18;

  typedef enum logic [3:0] {
    STATE_IDLE,
    STATE_COLLECT,
    STATE_MATCH,
    STATE_PLAN,
    STATE_WALK,
    STATE_SEND,
    STATE_COMMIT,
    STATE_FINISH
  } state_e;

  typedef enum logic [1:0] {
    PHASE_DESIGNS,
    PHASE_CANDIDATES,
    PHASE_MISSING,
    PHASE_END
  } phase_e;

  state_e                  state;

  // JOB FIELDS
  logic   [ NUM_SLOTS-1:0] slot_mask;
  logic   [EXPECTED_W-1:0] expected;
  logic   [EXPECTED_W-1:0] design_count;
  logic                    design_mode;
  logic   [    FREQ_W-1:0] tolerance;
  logic   [    FREQ_W-1:0] min_spacing;

  assign slot_mask = job.desc.slot_mask[NUM_SLOTS-1:0];
  assign expected = job.desc.expected_count;
  assign design_mode = job.desc.use_design_list;
  assign design_count = (expected > EXPECTED_W'(NUM_SLOTS)) ? EXPECTED_W'(NUM_SLOTS) : expected;
  assign tolerance = job.cfg.tolerance;
  assign min_spacing = job.cfg.min_spacing;

  // DESIGN LIST
  logic [FREQ_W-1:0] design_freq_list[NUM_SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < NUM_SLOTS; index++) begin
        design_freq_list[index] <= '0;
      end
    end else if (host_mem_wr && host_mem_sel == MEM_DESIGN_LIST &&
                 host_mem_addr < 16'(NUM_SLOTS)) begin
      design_freq_list[host_mem_addr[SLOT_INDEX_W-1:0]] <= host_mem_wdata;
    end
  end

  // CANDIDATE INPUT
  // Stage 0 takes the candidate, and the multiplier's operand registers take
  // its fraction and the step beside it. Stage 1 holds the partial products,
  // stage 2 their sum, stage 3 the rounded frequency word and stage 4 its
  // distance to every design frequency, which decides whether a re-search
  // candidate is inserted.
  localparam int unsigned FRAC_PRODUCT_W = FRAC_W + FREQ_W;  // modulo 2^48 is enough

  logic                               collecting;
  logic                               research;  // collecting the re-search pass
  logic          [               4:0] in_valid;
  cand_t                              in_cand                                    [        3];
  logic                               frac_load;
  logic signed   [FRAC_PRODUCT_W-1:0] frac_product;
  logic          [        FREQ_W-1:0] rounded;
  assign_entry_t                      entry_cf;
  assign_entry_t                      entry_test;
  assign_entry_t                      entry_insert;
  logic          [        DIST_W-1:0] distance                                   [NUM_SLOTS];
  logic          [     NUM_SLOTS-1:0] missing_first;
  logic          [     NUM_SLOTS-1:0] near_missing;
  logic                               keep;
  logic                               input_empty;

  assign collecting  = (state == STATE_COLLECT) || (state == STATE_PLAN);
  assign input_empty = (in_valid == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || job.halt || job.start) begin
      in_valid <= '0;
    end else begin
      in_valid <= {in_valid[3:0], collecting && cands.valid && cands.ready};
    end
  end

  assign rounded = FREQ_W'(({entry_cf.freq, 16'h8000} + frac_product) >> FRAC_W);

  always_ff @(posedge clk) begin
    in_cand[0] <= cands.data;
    in_cand[1] <= in_cand[0];
    in_cand[2] <= in_cand[1];
  end

  // The operand registers load only while a candidate is offered. Loaded in
  // every cycle, they would share their inputs with in_cand[0] and with other
  // units' copies of the step, and synthesis could merge them.
  assign frac_load = collecting && cands.valid;

  lr_mul #(
      .A_W     (FRAC_W),
      .B_W     (FREQ_W),
      .A_SIGNED(1'b0),
      .P_W     (FRAC_PRODUCT_W)
  ) u_frac_mul (
      .clk (clk),
      .load(frac_load),
      .a   (cands.data.frac),
      .b   (job.desc.step),
      .p   (frac_product)
  );

  always_comb begin
    entry_cf          = '0;
    entry_cf.freq     = in_cand[2].freq;
    entry_cf.frac     = in_cand[2].frac;
    entry_cf.width    = in_cand[2].width;
    entry_cf.prominence = in_cand[2].prominence;
    entry_cf.flags    = in_cand[2].flags;
    entry_cf.slot     = in_cand[2].slot;
    entry_cf.research = research;
  end

  always_ff @(posedge clk) begin
    entry_test    <= entry_cf;
    entry_test.cf <= rounded;
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < NUM_SLOTS; index++) begin
      distance[index] <= abs_distance(entry_test.cf, design_freq_list[index]);
    end
    entry_insert <= entry_test;
    keep         <= !entry_test.research;
  end

  // A re-search candidate is kept only near a design frequency that the
  // first pass left missing.
  always_comb begin
    for (int index = 0; index < NUM_SLOTS; index++) begin
      near_missing[index] = missing_first[index] && (distance[index] <= DIST_W'(tolerance));
    end
  end

  function automatic logic [DIST_W-1:0] abs_distance(logic [FREQ_W-1:0] a, logic [FREQ_W-1:0] b);
    logic [DIST_W-1:0] a_minus_b;
    logic [DIST_W-1:0] b_minus_a;
    a_minus_b = {a[FREQ_W-1], a} - {b[FREQ_W-1], b};
    b_minus_a = {b[FREQ_W-1], b} - {a[FREQ_W-1], a};
    return a_minus_b[DIST_W-1] ? b_minus_a : a_minus_b;
  endfunction

  // SORTED LIST
  assign_entry_t                  entries       [DEPTH];
  logic          [     DEPTH-1:0] filled;
  logic          [   COUNT_W-1:0] count;
  logic                           list_full;
  logic                           offered;  // a candidate for the list
  logic                           replace;
  logic                           insert;
  logic          [KEEP_KEY_W-1:0] weakest_key;
  logic          [     IDX_W-1:0] weakest_index;
  logic          [   WIDTH_W-1:0] width_min;

  // KEEP RULE
  // A full list drops one candidate for every one offered: the new one, or
  // the least prominent entry it replaces. A re-search candidate always
  // replaces an entry of the own sweep when one is left.
  assign offered = in_valid[4] && (keep || |near_missing);
  assign replace = list_full && ((entry_insert.research && !weakest_key[KEEP_KEY_W-1]) ||
                                 (entry_insert.prominence > weakest_key[MAG_W-1:0]));
  assign insert = offered && (!list_full || replace);

  lr_assign_sort #(
      .DEPTH(DEPTH)
  ) u_sort (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (job.start),
      .insert       (offered),
      .replace      (replace),
      .entry        (entry_insert),
      .entries      (entries),
      .filled       (filled),
      .count        (count),
      .full         (list_full),
      .weakest_key  (weakest_key),
      .weakest_index(weakest_index)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || job.halt || job.start) begin
      cand_drop <= 1'b0;
    end else begin
      cand_drop <= offered && list_full;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job.start) begin
      width_min <= '1;
    end else if (insert && !entry_insert.flags.unreliable &&
                 WIDTH_W'(entry_insert.width) < width_min) begin
      width_min <= WIDTH_W'(entry_insert.width);
    end
  end

  function automatic logic is_wide(logic [15:0] width, logic [WIDTH_W-1:0] narrowest);
    return WIDTH_W'(width) >= (narrowest << 1) + WIDTH_W'(16);
  endfunction

  // MATCH SCAN
  // Stage A reads entry scan_index and forms both differences to the design
  // frequency, stage B keeps the nearest usable one within the tolerance.
  logic [  EXPECTED_W-1:0] scan_design;
  logic [       IDX_W-1:0] scan_index;
  logic                    scan_issue;
  logic                    scan_busy;
  logic                    a_valid;
  logic                    a_first;
  logic                    a_last;
  logic                    a_usable;
  logic [SLOT_INDEX_W-1:0] a_design;
  logic [       IDX_W-1:0] a_index;
  logic [      DIST_W-1:0] a_distance;
  logic                    b_within;
  logic                    b_better;
  logic                    best_found;
  logic [      DIST_W-1:0] best_distance;
  logic [       IDX_W-1:0] best_index;
  logic                    next_found;
  logic [       IDX_W-1:0] next_index;

  logic [   NUM_SLOTS-1:0] match_found;
  logic [   NUM_SLOTS-1:0] match_shared;  // matched a candidate owned by a lower index
  logic [       IDX_W-1:0] match_index                                                 [NUM_SLOTS];
  logic [       DEPTH-1:0] taken;
  logic [       DEPTH-1:0] shared;

  assign scan_issue = (state == STATE_MATCH) && scan_busy;

  always_ff @(posedge clk) begin
    a_valid <= scan_issue && rst_n && !job.halt;
    a_first <= (scan_index == '0);
    a_last <= (COUNT_W'(scan_index) == count - 1'b1);
    a_design <= scan_design[SLOT_INDEX_W-1:0];
    a_index <= scan_index;
    a_usable <= filled[scan_index] && !entries[scan_index].flags.unreliable;
    a_distance <= abs_distance(
        entries[scan_index].cf, design_freq_list[scan_design[SLOT_INDEX_W-1:0]]
    );
  end

  assign b_within = a_usable && (a_distance <= DIST_W'(tolerance));
  assign b_better = b_within && (a_first || !best_found || a_distance < best_distance);

  always_comb begin
    next_found = a_first ? 1'b0 : best_found;
    next_index = best_index;
    if (b_better) begin
      next_found = 1'b1;
      next_index = a_index;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid) begin
      best_found <= next_found;
      best_index <= next_index;
      if (b_better) begin
        best_distance <= a_distance;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || state != STATE_MATCH) begin
      scan_design <= '0;
      scan_index  <= '0;
      scan_busy   <= (design_count != '0) && (count != '0);
    end else if (scan_busy) begin
      if (COUNT_W'(scan_index) == count - 1'b1) begin
        scan_index <= '0;
        if (scan_design == design_count - 1'b1) begin
          scan_busy <= 1'b0;
        end else begin
          scan_design <= scan_design + 1'b1;
        end
      end else begin
        scan_index <= scan_index + 1'b1;
      end
    end
  end

  // The results are cleared while candidates are collected and stay for
  // the walk.
  always_ff @(posedge clk) begin
    if (!rst_n || state == STATE_COLLECT) begin
      match_found  <= '0;
      match_shared <= '0;
      taken        <= '0;
      shared       <= '0;
    end else if (a_valid && a_last && next_found) begin
      match_found[a_design] <= 1'b1;
      match_index[a_design] <= next_index;
      if (taken[next_index]) begin
        match_shared[a_design] <= 1'b1;
        shared[next_index] <= 1'b1;
      end else begin
        taken[next_index] <= 1'b1;
      end
    end
  end

  // MISSING DESIGN FREQUENCIES
  logic [NUM_SLOTS-1:0] design_valid;
  logic [NUM_SLOTS-1:0] missing_now;
  logic                 match_settled;

  always_comb begin
    for (int index = 0; index < NUM_SLOTS; index++) begin
      design_valid[index] = (EXPECTED_W'(index) < design_count);
    end
  end

  assign missing_now   = design_valid & ~match_found;
  assign match_settled = !scan_busy && !a_valid;

  // RE-SEARCH REQUESTS
  logic [EXPECTED_W-1:0] plan_design;
  logic                  plan_start;
  logic                  plan_wait;
  logic                  planner_busy;
  logic                  research_done;
  logic [ NUM_SLOTS-1:0] missing_above;
  logic [    GRID_W-1:0] grid_points;
  logic [    SLOT_W-1:0] lowest_slot;
  logic [      SLOT_W:0] comb_slots;

  always_comb begin
    lowest_slot = '0;
    comb_slots  = '0;
    for (int index = NUM_SLOTS - 1; index >= 0; index--) begin
      if (slot_mask[index]) begin
        lowest_slot = SLOT_W'(index);
      end
    end
    for (int index = 0; index < NUM_SLOTS; index++) begin
      comb_slots = comb_slots + (SLOT_W + 1)'(slot_mask[index]);
    end
    for (int index = 0; index < NUM_SLOTS; index++) begin
      missing_above[index] = 1'b0;
      for (int upper = index + 1; upper < NUM_SLOTS; upper++) begin
        missing_above[index] = missing_above[index] || missing_first[upper];
      end
    end
  end

  // G = K P, taken at the job start and ready three cycles later. The
  // planner reads it no sooner than four cycles after the start.
  logic [SLOT_W:0] grid_slots;

  assign grid_slots = job.desc.comb ? comb_slots : (SLOT_W + 1)'(1);

  lr_mul #(
      .A_W     (SLOT_W + 1),
      .B_W     (POINTS_W),
      .A_SIGNED(1'b0),
      .B_SIGNED(1'b0),
      .P_W     (GRID_W)
  ) u_grid_mul (
      .clk (clk),
      .load(job.start),
      .a   (grid_slots),
      .b   (job.desc.points),
      .p   (grid_points)
  );

  assign plan_start = (state == STATE_PLAN) && !plan_wait &&
      (plan_design < design_count) && missing_first[plan_design[SLOT_INDEX_W-1:0]];

  lr_assign_window u_window (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (job.halt || job.start),
      .plan        (plan_start),
      .design_freq (design_freq_list[plan_design[SLOT_INDEX_W-1:0]]),
      .last        (!missing_above[plan_design[SLOT_INDEX_W-1:0]]),
      .sweep_start (job.desc.start),
      .sweep_step  (job.desc.step),
      .points      (job.desc.points),
      .grid_points (grid_points),
      .slot        (lowest_slot),
      .repeats_log2(job.desc.repeats_log2),
      .busy        (planner_busy),
      .windows     (windows)
  );

  // RECORD WALK
  phase_e                         phase;
  logic          [EXPECTED_W-1:0] walk_design;
  logic          [   COUNT_W-1:0] walk_index;
  logic          [EXPECTED_W-1:0] counted;
  logic          [ NUM_SLOTS-1:0] slots_left;
  logic          [ NUM_SLOTS-1:0] slot_used;
  logic          [    FREQ_W-1:0] slot_freq       [NUM_SLOTS];
  logic                           have_last;
  logic          [    FREQ_W-1:0] last_freq;
  logic                           slot_free;
  logic          [    SLOT_W-1:0] slot_next;
  logic                           walking;
  logic                           fetched;  // item registers hold the current step's item
  /* verilator lint_off UNUSEDSIGNAL */
  assign_entry_t                  item;  // its prominence served the keep rule
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [     IDX_W-1:0] item_index;
  logic                           item_taken;
  logic                           item_shared;
  logic                           design_found;
  logic                           design_shared;
  logic                           design_researched;
  logic                           item_record;
  logic                           item_counts;
  logic                           item_takes_slot;
  logic                           item_assigns;
  outcome_t                       outcome;
  logic                           has_candidate;
  logic                           is_design;

  assign walking = (state == STATE_WALK);

  always_comb begin
    slot_free = (slots_left != '0);
    slot_next = '0;
    for (int index = NUM_SLOTS - 1; index >= 0; index--) begin
      if (slots_left[index]) begin
        slot_next = SLOT_W'(index);
      end
    end
  end

  // Item fetch
  // Every walk step reads its list entry and the flags indexed by it into
  // registers in a cycle of its own and decides on them in the next, so the
  // wide list read never reaches the spacing test and the slot write.
  always_comb begin
    item_index = IDX_W'(walk_index);
    if (phase == PHASE_DESIGNS) begin
      item_index = match_index[walk_design[SLOT_INDEX_W-1:0]];
    end
  end

  always_ff @(posedge clk) begin
    fetched <= rst_n && walking && !fetched;
  end

  always_ff @(posedge clk) begin
    if (walking && !fetched) begin
      item              <= entries[item_index];
      item_taken        <= taken[item_index];
      item_shared       <= shared[item_index];
      design_found      <= match_found[walk_design[SLOT_INDEX_W-1:0]];
      design_shared     <= match_shared[walk_design[SLOT_INDEX_W-1:0]];
      design_researched <= missing_first[walk_design[SLOT_INDEX_W-1:0]];
    end
  end

  // Step decision
  always_comb begin
    outcome         = '0;
    item_record     = 1'b0;
    item_counts     = 1'b0;
    item_takes_slot = 1'b0;
    item_assigns    = 1'b0;
    has_candidate   = 1'b0;
    is_design       = 1'b0;

    if (fetched) begin
      case (phase)
        PHASE_DESIGNS: begin
          if (walk_design < design_count) begin
            item_record        = 1'b1;
            is_design          = 1'b1;
            item_takes_slot    = 1'b1;
            has_candidate      = design_found;
            outcome.matched    = has_candidate;
            outcome.missing    = !has_candidate;
            outcome.researched = research_done && design_researched;
            if (has_candidate) begin
              outcome.merged = design_shared || item_shared;
              outcome.wide = is_wide(item.width, width_min);
              outcome.from_research = item.research;
              if (!design_shared) begin
                if (have_last && !spacing_ok(item.cf, last_freq, min_spacing)) begin
                  outcome.spacing = 1'b1;
                end else begin
                  item_counts      = 1'b1;
                  item_assigns     = slot_free;
                  outcome.assigned = slot_free;
                  outcome.no_slot  = !slot_free;
                end
              end
            end
          end
        end

        PHASE_CANDIDATES: begin
          if (walk_index < count && !(design_mode && item_taken)) begin
            item_record           = 1'b1;
            has_candidate         = 1'b1;
            outcome.from_research = item.research;
            if (item.flags.unreliable) begin
              outcome.unreliable = 1'b1;
            end else begin
              outcome.wide = is_wide(item.width, width_min);
              if (design_mode) begin
                outcome.extra = 1'b1;
              end else if (have_last && !spacing_ok(item.cf, last_freq, min_spacing)) begin
                outcome.spacing = 1'b1;
              end else if (expected == '0 || counted < expected) begin
                item_counts      = 1'b1;
                item_takes_slot  = 1'b1;
                item_assigns     = slot_free;
                outcome.matched  = 1'b1;
                outcome.assigned = slot_free;
                outcome.no_slot  = !slot_free;
              end else begin
                outcome.extra = 1'b1;
              end
            end
          end
        end

        PHASE_MISSING: begin
          if (counted < expected) begin
            item_record     = 1'b1;
            outcome.missing = 1'b1;
          end
        end

        default: ;
      endcase
    end
  end

  // Record words
  rec_header_t                  header;
  logic        [           1:0] beat;
  logic        [AXI_DATA_W-1:0] candidate_word;
  logic        [AXI_DATA_W-1:0] result_word;

  always_ff @(posedge clk) begin
    if (state == STATE_WALK && item_record) begin
      header <= '0;
      header.kind <= REC_ASSIGN;
      header.length <= 8'(REC_ASSIGN_WORDS);
      header.tag <= job.desc.tag;
      header.aux <= item_assigns ? {4'b1000, slot_next} : 8'h00;
      header.info <= 16'(outcome);
      candidate_word <= has_candidate ? {item.width, item.frac, item.freq} : '0;
      result_word <= {
        12'b0,
        has_candidate ? {item.slot, item.flags} : 12'b0,
        is_design,
        is_design ? walk_design : EXPECTED_W'(0),
        has_candidate ? item.cf : 32'b0
      };
    end
  end

  always_comb begin
    records.valid = (state == STATE_SEND);
    case (beat)
      2'd0: records.data.data = header;
      2'd1: records.data.data = candidate_word;
      default: records.data.data = result_word;
    endcase
    records.data.last = (beat == 2'(REC_ASSIGN_WORDS - 1));
  end

  // COMMITS
  logic [SLOT_W:0] commit_slot;
  logic            commit_feed;
  logic            committer_busy;

  assign commit_feed = (state == STATE_COMMIT) && (commit_slot < (SLOT_W + 1)'(NUM_SLOTS)) &&
      slot_used[commit_slot[SLOT_INDEX_W-1:0]];

  lr_assign_commit #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_commit (
      .clk       (clk),
      .rst_n     (rst_n),
      .feed      (commit_feed),
      .feed_slot (commit_slot[SLOT_W-1:0]),
      .feed_freq (slot_freq[commit_slot[SLOT_INDEX_W-1:0]]),
      .delay     (job.cfg.delay),
      .tone_table(tone_table),
      .busy      (committer_busy)
  );

  // CONTROL
  logic chain_seen;
  logic halted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= STATE_IDLE;
      phase         <= PHASE_END;
      research      <= 1'b0;
      research_done <= 1'b0;
      chain_seen    <= 1'b0;
      missing_first <= '0;
      plan_design   <= '0;
      plan_wait     <= 1'b0;
      walk_design   <= '0;
      walk_index    <= '0;
      counted       <= '0;
      slots_left    <= '0;
      slot_used     <= '0;
      have_last     <= 1'b0;
      beat          <= '0;
      commit_slot   <= '0;
      assign_done   <= 1'b0;
      halted        <= 1'b0;
    end else begin
      assign_done <= 1'b0;
      if (chain_done) begin
        chain_seen <= 1'b1;
      end

      // A halt drops everything except a commit sequence that has begun,
      // which ends without the done pulse.
      if (job.halt && state == STATE_COMMIT) begin
        halted <= 1'b1;
      end
      if ((job.halt && state != STATE_COMMIT) || job.start) begin
        halted        <= 1'b0;
        state         <= (job.start && job.desc.kind == JOB_SEARCH) ? STATE_COLLECT : STATE_IDLE;
        research      <= 1'b0;
        research_done <= 1'b0;
        chain_seen    <= 1'b0;
        missing_first <= '0;
        slot_used     <= '0;
      end else begin
        case (state)
          STATE_IDLE: begin
          end

          STATE_COLLECT: begin
            if ((chain_seen || chain_done) && input_empty) begin
              chain_seen  <= 1'b0;
              state       <= design_mode ? STATE_MATCH : STATE_WALK;
              phase       <= design_mode ? PHASE_DESIGNS : PHASE_CANDIDATES;
              walk_design <= '0;
              walk_index  <= '0;
              counted     <= '0;
              slots_left  <= slot_mask;
              have_last   <= 1'b0;
            end
          end

          STATE_MATCH: begin
            if (match_settled && !scan_issue) begin
              if (!research_done && missing_now != '0) begin
                missing_first <= missing_now;
                research      <= 1'b1;
                research_done <= 1'b1;
                plan_design   <= '0;
                plan_wait     <= 1'b0;
                state         <= STATE_PLAN;
              end else begin
                state <= STATE_WALK;
              end
            end
          end

          STATE_PLAN: begin
            if (plan_start) begin
              plan_wait <= 1'b1;
            end else if (plan_wait) begin
              if (!planner_busy) begin
                plan_wait   <= 1'b0;
                plan_design <= plan_design + 1'b1;
              end
            end else if (plan_design < design_count) begin
              plan_design <= plan_design + 1'b1;
            end else begin
              state <= STATE_COLLECT;
            end
          end

          STATE_WALK: begin
            if (item_record) begin
              beat  <= '0;
              state <= STATE_SEND;
            end
            if (item_counts) begin
              have_last <= 1'b1;
              last_freq <= item.cf;
              if (phase == PHASE_CANDIDATES) begin
                counted <= counted + 1'b1;
              end
            end
            if (item_takes_slot && slot_free) begin
              slots_left[slot_next[SLOT_INDEX_W-1:0]] <= 1'b0;
            end
            if (item_assigns) begin
              slot_used[slot_next[SLOT_INDEX_W-1:0]] <= 1'b1;
              slot_freq[slot_next[SLOT_INDEX_W-1:0]] <= item.cf;
            end

            if (fetched) begin
              case (phase)
                PHASE_DESIGNS: begin
                  if (walk_design < design_count) begin
                    walk_design <= walk_design + 1'b1;
                  end else begin
                    phase <= PHASE_CANDIDATES;
                  end
                end
                PHASE_CANDIDATES: begin
                  if (walk_index < count) begin
                    walk_index <= walk_index + 1'b1;
                  end else begin
                    phase <= design_mode ? PHASE_END : PHASE_MISSING;
                  end
                end
                PHASE_MISSING: begin
                  if (counted < expected) begin
                    counted <= counted + 1'b1;
                  end else begin
                    phase <= PHASE_END;
                  end
                end
                default: begin
                  commit_slot <= '0;
                  state       <= STATE_COMMIT;
                end
              endcase
            end
          end

          STATE_SEND: begin
            if (records.ready) begin
              beat <= beat + 1'b1;
              if (records.data.last) begin
                state <= STATE_WALK;
              end
            end
          end

          STATE_COMMIT: begin
            if (commit_slot < (SLOT_W + 1)'(NUM_SLOTS)) begin
              commit_slot <= commit_slot + 1'b1;
            end else if (!committer_busy) begin
              state <= STATE_FINISH;
            end
          end

          STATE_FINISH: begin
            assign_done <= !halted;
            halted      <= 1'b0;
            state       <= STATE_IDLE;
          end

          default: state <= STATE_IDLE;
        endcase
      end
    end
  end

  // IDLE
  // Registered, so it rises one cycle after the unit and its committer go
  // quiet. Only a start leaves STATE_IDLE, and it clears the flag in the
  // same edge as the state moves.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle <= 1'b1;
    end else begin
      idle <= (state == STATE_IDLE) && !committer_busy && !job.start;
    end
  end

endmodule
