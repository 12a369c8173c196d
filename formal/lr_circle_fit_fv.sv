// Formal harness of the circle fit's window store and result table, with a free stand-in datapath.
module lr_circle_fit_fv
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 2,
    parameter int unsigned BANK_DEPTH = 4,
    parameter  int unsigned ACCEPT_WAIT  = 2,  // longest wait of the datapath before it takes a window
    parameter int unsigned GOAL = 0,  // 0 checks the properties, else names a goal
    localparam int unsigned PASS_LATENCY = 4,
    localparam int unsigned PASS_SPAN = BANK_DEPTH + PASS_LATENCY + 1,
    localparam int unsigned FIT_MAX = 3 * PASS_SPAN + 4,  // longest fit of the datapath
    localparam int unsigned ACCEPT_LIMIT = FIT_MAX + 2 * ACCEPT_WAIT + 1,
    localparam int unsigned AGE_W = $clog2(ACCEPT_LIMIT + 2)
) (
    input logic clk,
    input logic rst_n,

    // Job
    input logic start,
    input logic halt,
    input logic end_job,
    input logic track_job,
    input logic fit_bit,
    input logic lower_sideband,
    input logic step_down,

    // Point stream
    input logic       points_valid,
    input logic       points_ready,
    input logic       point_first,
    input logic       point_last,
    input logic [1:0] point_slot,

    // Datapath choices
    input logic dp_ready,
    input logic dp_pass,
    input logic dp_ends,
    input logic dp_finish,

    // Result table read
    input logic [SLOT_W-1:0] read_slot
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned COUNT_W = $clog2(BANK_DEPTH + 1);
  localparam int unsigned FIT_AGE_W = $clog2(FIT_MAX + 1);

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
  // A job starts only when none is active. A halt comes only in an active
  // job and is followed by the end of the job at any later time. Without a
  // halt the job ends only when the unit is idle and no window point is
  // open or taken on the stream, as the tracker ends it after its FIT
  // records.
  logic active;
  logic halted;  // halted since the start of the job
  logic held_track;
  logic held_fit;
  logic held_lower;
  logic held_down;
  logic idle;
  logic stream_open;
  logic take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      halted <= 1'b0;
    end else if (start) begin
      active <= 1'b1;
      halted <= 1'b0;
    end else begin
      if (halt) begin
        halted <= 1'b1;
      end
      if (end_job) begin
        active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      held_track <= track_job;
      held_fit   <= fit_bit;
      held_lower <= lower_sideband;
      held_down  <= step_down;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!start || !active);
      assume (!halt || (active && !start));
      assume (!end_job || (active && !start && (halted || (idle && !stream_open && !take))));
    end
  end

  // UNIT INTERFACES
  lr_job_if job ();
  lr_stream_if #(.T(norm_point_t)) points ();
  lr_fit_if results ();

  logic [COUNT_W-1:0] stream_count;

  always_comb begin
    job.start           = start;
    job.active          = active;
    job.halt            = halt;
    job.abort           = 1'b0;
    job.done            = 1'b0;
    job.status          = DONE_OK;
    job.desc            = '0;
    job.desc.kind       = (start ? track_job : held_track) ? JOB_TRACK : JOB_SEARCH;
    job.desc.fit        = start ? fit_bit : held_fit;
    job.desc.points     = POINTS_W'(BANK_DEPTH / 2);
    job.desc.step       = '0;
    job.desc.step[31]   = start ? step_down : held_down;
    job.cfg             = '0;
    job.cfg.lo_freq[31] = start ? lower_sideband : held_lower;

    points.valid        = points_valid;
    points.ready        = points_ready;
    points.data         = '0;
    points.data.slot    = SLOT_W'(point_slot);
    points.data.step    = point_first ? '0 : STEP_W'(stream_count);
    points.data.last    = point_last;
    results.read_slot   = read_slot;
  end

  // STAND-IN DATAPATH
  // Takes a window at a free moment, at the latest ACCEPT_WAIT cycles after
  // it is offered, asks for passes at free moments and finishes at a free
  // moment, at the latest FIT_MAX cycles after it took the window. A pass is
  // asked for only while it can end before FIT_MAX, and the window is
  // finished only when no pass is under way, as the real datapath does.
  logic window_valid;
  logic window_ready;
  fit_window_t window;
  logic pass_start;
  logic pass_ends;
  logic pass_valid;
  fit_point_t pass_point;
  logic window_done;
  logic store_busy;
  logic result_valid;
  logic [SLOT_W-1:0] result_slot;
  fit_result_t result;

  logic accept;
  logic dp_busy;
  logic dp_drop;
  logic [FIT_AGE_W-1:0] fit_age;
  logic [AGE_W-1:0] offer_age;
  logic pass_open;  // a pass was requested and its last entry is still to come
  logic pass_closing;
  fit_window_t dp_window;

  assign dp_drop = halt || start;
  assign accept = window_valid && window_ready;
  assign pass_closing = pass_valid && pass_point.last;
  assign window_ready = !dp_busy && !dp_drop && (dp_ready || offer_age >= AGE_W'(ACCEPT_WAIT));
  assign pass_start   = (accept || dp_busy) && !dp_drop && !window_done && dp_pass &&
      (!pass_open || pass_closing) && ((accept ? 0 : 32'(fit_age)) + PASS_SPAN < FIT_MAX);
  assign pass_ends = dp_ends;
  assign window_done = dp_busy && !pass_open && (dp_finish || fit_age >= FIT_AGE_W'(FIT_MAX));

  always_ff @(posedge clk) begin
    if (!rst_n || dp_drop) begin
      dp_busy   <= 1'b0;
      pass_open <= 1'b0;
      offer_age <= '0;
    end else begin
      if (accept) begin
        dp_busy <= 1'b1;
      end else if (window_done) begin
        dp_busy <= 1'b0;
      end

      if (pass_start) begin
        pass_open <= 1'b1;
      end else if (pass_closing) begin
        pass_open <= 1'b0;
      end

      if (window_valid && !accept) begin
        offer_age <= offer_age + 1'b1;
      end else begin
        offer_age <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      dp_window <= window;
      fit_age   <= FIT_AGE_W'(1);
    end else if (fit_age < FIT_AGE_W'(FIT_MAX)) begin
      fit_age <= fit_age + 1'b1;
    end
  end

  // The result carries the window's slot, kind and N, so that the table
  // can be followed
  always_comb begin
    result_valid  = window_done;
    result_slot   = dp_window.slot;
    result        = '0;
    result.window = dp_window.window;
    result.points = dp_window.points;
  end

  // UNITS
  lr_fit_store #(
      .NUM_SLOTS (NUM_SLOTS),
      .BANK_DEPTH(BANK_DEPTH)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .job         (job),
      .points      (points),
      .point_word  ('0),
      .window_valid(window_valid),
      .window_ready(window_ready),
      .window      (window),
      .pass_start  (pass_start),
      .pass_ends   (pass_ends),
      .pass_valid  (pass_valid),
      .pass_point  (pass_point),
      .window_done (window_done),
      .busy        (store_busy)
  );

  lr_fit_results #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_results (
      .clk          (clk),
      .rst_n        (rst_n),
      .job          (job),
      .result_valid (result_valid),
      .result_slot  (result_slot),
      .result       (result),
      .store_busy   (store_busy),
      .datapath_busy(dp_busy),
      .results      (results)
  );

  assign idle = results.idle;

  // STREAM DISCIPLINE
  // Every point after the first of a window continues an open window, and
  // a window has 2 to BANK_DEPTH points. One point would make the two-entry
  // pass a single entry, and the specification's windows have 32 or more. After a halt the points of the interrupted
  // window may still come, and a window begun after the halt never ends.
  logic begun_halted;  // the open window began after the halt

  assign take = points_valid && points_ready && (job.desc.kind == JOB_TRACK) && job.desc.fit &&
      active && !halt && !start;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      stream_open  <= 1'b0;
      stream_count <= '0;
      begun_halted <= 1'b0;
    end else if (take) begin
      stream_open  <= !point_last;
      stream_count <= point_first ? COUNT_W'(1) : stream_count + 1'b1;
      if (point_first) begin
        begun_halted <= halted;
      end
    end
  end

  always_comb begin
    if (rst_n && take) begin
      assume (point_first || stream_open);
      assume (!(point_first && point_last));
      assume (point_first || stream_count < COUNT_W'(BANK_DEPTH));
      assume (!(!point_first && stream_count == COUNT_W'(BANK_DEPTH - 1)) || point_last);
      assume (!(halted && point_last && (point_first || begun_halted)));
    end
  end

  // WINDOW REFERENCE
  // Windows as the interface specification defines them, from the stream
  // and the hand-off alone. A window keeps its points when its first point
  // finds room, and is stored once its last point is taken. Stored windows
  // queue in the order stored until the datapath takes them.
  logic                            flush;
  logic                            room;
  logic                            kept;
  logic                            kept_open;
  logic [COUNT_W-1:0]              kept_count;
  logic [ SLOT_W-1:0]              kept_slot;
  logic [        1:0]              queue_length;
  logic [  BANKS-1:0][COUNT_W-1:0] queue_points;
  logic [  BANKS-1:0][ SLOT_W-1:0] queue_slot;
  logic [  BANKS-1:0][  AGE_W-1:0] queue_age;
  logic [  BANKS-1:0]              queue_bank;
  logic [  BANKS-1:0]              queue_bank_known;  // the window's last write has landed
  logic                            fitting;
  logic [COUNT_W-1:0]              fit_points;
  logic                            fit_bank;
  logic                            store_window;
  logic [COUNT_W-1:0]              store_points;
  logic [ SLOT_W-1:0]              store_slot;
  logic [        1:0]              occupied;

  assign flush        = halt || start || !active;
  assign occupied     = queue_length + 2'(fitting) - 2'(window_done && fitting);
  assign room         = kept_open || (occupied < 2'd2);
  assign kept         = take && (point_first ? room : kept_open);

  assign store_window = kept && point_last;
  assign store_points = point_first ? COUNT_W'(1) : kept_count + 1'b1;
  assign store_slot   = point_first ? SLOT_W'(point_slot) : kept_slot;

  // BANK OBSERVATION
  // Each kept point must be written in the cycle after it is taken. The
  // written bank is seen on the enables of the two RAMs.
  logic             write_due;
  logic             write_first;
  logic             write_last;
  logic [BANKS-1:0] bank_write;
  logic [BANKS-1:0] bank_read;
  logic             written_bank;
  logic             sealing;  // the last write of a stored window
  logic             open_known;
  logic             open_bank;
  logic [BANKS-1:0] sealed;  // holds a stored window that is waiting or being fitted
  logic             head_bank;

  assign bank_write   = u_dut.ram_we;
  assign bank_read    = u_dut.ram_cs & ~u_dut.ram_we;
  assign written_bank = bank_write[1];
  assign sealing      = write_due && write_last && (bank_write != '0);
  assign head_bank    = queue_bank_known[0] ? queue_bank[0] : written_bank;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      sealed[b] = fitting && (fit_bank == 1'(b));
      for (int i = 0; i < BANKS; i++) begin
        if (2'(i) < queue_length && queue_bank_known[i] && queue_bank[i] == 1'(b)) begin
          sealed[b] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_due <= 1'b0;
    end else begin
      write_due <= kept;
    end
    write_first <= point_first;
    write_last  <= point_last;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      open_known <= 1'b0;
    end else if (write_due && bank_write != '0) begin
      open_known <= !write_last;
      open_bank  <= written_bank;
    end
  end

  // QUEUE UPDATE
  logic [      1:0]              next_length;
  logic [BANKS-1:0][COUNT_W-1:0] next_points;
  logic [BANKS-1:0][ SLOT_W-1:0] next_slot;
  logic [BANKS-1:0][  AGE_W-1:0] next_age;
  logic [BANKS-1:0]              next_bank;
  logic [BANKS-1:0]              next_known;

  always_comb begin
    next_length = queue_length;
    next_points = queue_points;
    next_slot   = queue_slot;
    next_bank   = queue_bank;
    next_known  = queue_bank_known;
    for (int i = 0; i < BANKS; i++) begin
      next_age[i] = (queue_age[i] == '1) ? queue_age[i] : queue_age[i] + 1'b1;
      if (sealing && !queue_bank_known[i] && 2'(i) < queue_length) begin
        next_bank[i]  = written_bank;
        next_known[i] = 1'b1;
      end
    end

    if (accept) begin
      next_length    = next_length - 1'b1;
      next_points[0] = next_points[1];
      next_slot[0]   = next_slot[1];
      next_age[0]    = next_age[1];
      next_bank[0]   = next_bank[1];
      next_known[0]  = next_known[1];
    end

    if (store_window) begin
      next_points[next_length[0]] = store_points;
      next_slot[next_length[0]]   = store_slot;
      next_age[next_length[0]]    = '0;
      next_known[next_length[0]]  = 1'b0;
      next_length                 = next_length + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      kept_open    <= 1'b0;
      queue_length <= '0;
      fitting      <= 1'b0;
    end else begin
      queue_length <= next_length;

      if (take && point_first) begin
        kept_open <= room && !point_last;
      end else if (kept && point_last) begin
        kept_open <= 1'b0;
      end

      if (accept) begin
        fitting <= 1'b1;
      end else if (window_done) begin
        fitting <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    queue_points     <= next_points;
    queue_slot       <= next_slot;
    queue_age        <= next_age;
    queue_bank       <= next_bank;
    queue_bank_known <= next_known;
    if (kept) begin
      kept_count <= store_points;
      if (point_first) begin
        kept_slot <= SLOT_W'(point_slot);
      end
    end
    if (accept) begin
      fit_points <= queue_points[0];
      fit_bank   <= head_bank;
    end
  end

  // PASS REFERENCE
  logic [COUNT_W-1:0] pass_left;
  logic [ STEP_W-1:0] pass_index;
  logic [ STEP_W-1:0] pass_final;
  logic               pass_two;
  logic [        2:0] pass_lead;
  logic               pass_due;
  logic [COUNT_W-1:0] pass_points;

  assign pass_due    = (pass_left != '0) && (pass_lead == '0);
  assign pass_points = accept ? queue_points[0] : fit_points;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pass_left <= '0;
      pass_lead <= '0;
    end else if (pass_start) begin
      pass_left  <= pass_ends ? COUNT_W'(2) : pass_points;
      pass_two   <= pass_ends;
      pass_final <= STEP_W'(pass_points - 1'b1);
      pass_index <= '0;
      pass_lead  <= 3'(PASS_LATENCY - 1);
    end else begin
      if (pass_lead != '0) begin
        pass_lead <= pass_lead - 1'b1;
      end
      if (pass_due) begin
        pass_left  <= pass_left - 1'b1;
        pass_index <= pass_two ? pass_final : pass_index + 1'b1;
      end
    end
  end

  // RESULT TABLE REFERENCE
  logic [NUM_SLOTS-1:0]              table_full;
  logic [NUM_SLOTS-1:0][COUNT_W-1:0] table_points;
  logic                              read_in_range;
  logic                              read_full;
  logic [  COUNT_W-1:0]              read_points;
  logic                              read_checked;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      table_full <= '0;
    end else if (result_valid && !halt && 32'(result_slot) < NUM_SLOTS) begin
      table_full[result_slot[$clog2(NUM_SLOTS)-1:0]]   <= 1'b1;
      table_points[result_slot[$clog2(NUM_SLOTS)-1:0]] <= COUNT_W'(result.points);
    end
  end

  assign read_in_range = 32'(read_slot) < NUM_SLOTS;

  always_ff @(posedge clk) begin
    read_checked <= rst_n;
    read_full    <= read_in_range && table_full[read_slot[$clog2(NUM_SLOTS)-1:0]];
    read_points  <= table_points[read_slot[$clog2(NUM_SLOTS)-1:0]];
  end

  // PROPERTIES
  logic checking;

  assign checking = !first_cycle && rst_n;

  always_comb begin
    if (GOAL == 0 && checking) begin
      // every kept point written once, in the cycle after it is taken
      assert ((bank_write != '0) == write_due);
      assert (bank_write != 2'b11);

      // no write into a bank whose window is waiting or being fitted
      assert ((bank_write & sealed) == '0);

      // a window's later points go to the bank of its first point
      assert (!(write_due && !write_first) || (open_known && open_bank == written_bank));

      // reads only of the bank being fitted
      assert ((bank_read & ~sealed) == '0);
      assert (!bank_read[0] || (fitting && fit_bank == 1'b0));
      assert (!bank_read[1] || (fitting && fit_bank == 1'b1));

      // only a stored window is offered, the oldest first, and none while one is fitted
      assert (!window_valid || (queue_length != '0 && !fitting));
      assert (!window_valid || (COUNT_W'(window.points) == queue_points[0] &&
                                window.points <= POINTS_W'(BANK_DEPTH) &&
                                window.slot == queue_slot[0]));
      assert (!accept || queue_bank_known[0] || sealing);

      // every stored window taken within the bound
      assert (queue_length < 2'd1 || queue_age[0] <= AGE_W'(ACCEPT_LIMIT));
      assert (queue_length < 2'd2 || queue_age[1] <= AGE_W'(ACCEPT_LIMIT));

      // no result after a halt, and the table keeps the latest result of each slot
      assert (!(halted && result_valid && !halt));
      assert (!window_done || fitting);

      // not idle from the cycle after a kept first point until the result is written
      assert (!(kept_open || queue_length != '0 || fitting) || !idle);

      // passes of the fitted window, in RF order, without gaps
      assert (pass_valid == pass_due);
      assert (!pass_valid || (pass_point.index == pass_index &&
                              pass_point.last == (pass_left == COUNT_W'(1))));
    end
  end

  always_comb begin
    if (GOAL == 0 && checking && read_checked) begin
      assert (results.read_result.status.no_result == !read_full);
      assert (COUNT_W'(results.read_result.points) == (read_full ? read_points : '0));
      assert (results.read_result.points <= POINTS_W'(BANK_DEPTH));
    end
  end

  // REACHABILITY GOALS
  // Each goal is stated as never happening, so its task expects a trace.
  always_comb begin
    if (checking) begin
      case (GOAL)
        1:
        assert (!(fitting && bank_write != '0 && write_last && !write_first));  // fitted while the next is stored
        2: assert (!(halt && kept_open && kept_count >= COUNT_W'(2)));  // halt in mid-window
        3: assert (!(queue_length == 2'd2));  // two windows waiting
        4: assert (!(take && point_first && !room));  // a window finds no room
        5:
        assert (!(result_valid && !halt && table_full != '0 && queue_length != '0));  // a second result while a window waits
        default: ;
      endcase
    end
  end

endmodule
