// Record buffer, placement and head pointer of one ring.
module lr_dma_ring
  import lr_pkg::*;
#(
    parameter  int unsigned BUF_DEPTH   = 32,
    parameter  int unsigned OUTSTANDING = 4,
    parameter  bit          DROP_SHOTS  = 1'b0,
    localparam int unsigned PTR_W       = $clog2(BUF_DEPTH),
    localparam int unsigned LEN_W       = $clog2(AXI_MAX_BURST + 1)
) (
    input logic clk,
    input logic rst_n,

    // Producer
    input  logic      in_valid,
    output logic      in_ready,
    input  rec_beat_t in_data,

    // Ring registers
    input  logic [AXI_ADDR_W-1:0] base,
    input  logic [          23:0] size,
    input  logic [          23:0] tail,
    input  logic                  init,
    output logic [          23:0] head,
    output logic                  idle,

    input logic halt,
    input logic issue_enable,
    input logic [15:0] bus_timeout,

    // Burst request to the address channel
    output logic                  req_valid,
    input  logic                  req_grant,
    output logic [AXI_ADDR_W-1:0] req_addr,
    output logic [     LEN_W-1:0] req_len,
    output logic                  req_pad,
    output logic [           7:0] req_pad_len,
    output logic                  req_header,
    output logic [          15:0] req_seq,

    // Data beats to the write channel
    output logic [AXI_DATA_W-1:0] beat_data,
    input  logic                  beat_pop,

    // Write responses of this ring's ID
    input logic      resp_valid,
    input axi_resp_e resp,

    output logic                       error,
    output axi_resp_e                  error_resp,
    output logic      [AXI_ADDR_W-1:0] error_addr,
    output logic                       timeout,
    output logic                       shot_drop
);

  localparam int unsigned OFF_W = 24;
  localparam int unsigned TRACK_W = AXI_ADDR_W + 1 + OFF_W;
  localparam int unsigned COUNT_W = $clog2(OUTSTANDING + 1);

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic                  last;        // final burst of its record
    logic [OFF_W-1:0]      end_offset;
  } track_t;

  // Pointers wrap by their width, and a burst needs all its beats buffered
  if (((1 << PTR_W) != BUF_DEPTH) || (BUF_DEPTH < AXI_MAX_BURST)) begin : g_depth_check
    $error("BUF_DEPTH must be a power of two of at least AXI_MAX_BURST");
  end

  // BUFFER
  // Beats stay in the buffer until the write channel sends them. The issue
  // pointer marks beats already claimed by an address-channel burst, so a halt
  // can drop every unclaimed beat without disturbing a burst in flight.
  logic        [AXI_DATA_W:0] mem          [BUF_DEPTH];
  logic        [     PTR_W:0] wr_ptr;
  logic        [     PTR_W:0] rd_ptr;
  logic        [     PTR_W:0] issue_ptr;
  logic        [     PTR_W:0] held;
  logic        [     PTR_W:0] avail;
  logic                       push;
  logic                       claim;
  logic                       skip;
  logic                       discard;
  // Only the kind and length of a header are read here
  /* verilator lint_off UNUSEDSIGNAL */
  rec_beat_t                  issue_beat;
  rec_header_t                issue_header;
  /* verilator lint_on UNUSEDSIGNAL */

  assign held = wr_ptr - rd_ptr;
  assign avail = wr_ptr - issue_ptr;
  assign in_ready = (held != (PTR_W + 1)'(BUF_DEPTH));
  assign push = in_valid && in_ready;
  assign issue_beat = mem[issue_ptr[PTR_W-1:0]];
  assign issue_header = issue_beat.data;
  assign beat_data = mem[rd_ptr[PTR_W-1:0]][AXI_DATA_W:1];
  assign discard = halt || init;

  always_ff @(posedge clk) begin
    if (push) begin
      mem[wr_ptr[PTR_W-1:0]] <= in_data;
    end
  end

  // RECORD STATE
  logic                  rec_active;
  logic                  rec_first;  // next data burst starts with the header
  logic                  pad_pending;
  logic [           8:0] rec_left;  // words not yet claimed
  logic [AXI_ADDR_W-1:0] rec_addr;
  logic [AXI_ADDR_W-1:0] pad_addr;
  logic [           7:0] pad_words;
  logic [     OFF_W-1:0] rec_end;
  logic [          15:0] rec_seq;
  logic                  drop_active;
  logic [           8:0] drop_left;

  logic [     OFF_W-1:0] alloc;
  logic [          15:0] alloc_seq;
  logic [          15:0] head_seq;
  logic                  failed;

  // PLACEMENT
  logic [           8:0] length;
  logic [       OFF_W:0] length_bytes;
  logic [       OFF_W:0] used;
  logic [       OFF_W:0] to_end;
  logic                  need_pad;
  logic [       OFF_W:0] need;
  logic                  fits;
  logic                  is_shot;
  logic                  can_open;
  logic                  open;
  logic                  drop_open;
  logic [     OFF_W-1:0] start_offset;
  logic [       OFF_W:0] end_sum;

  assign length = (issue_header.length == 8'd0) ? 9'd1 : {1'b0, issue_header.length};
  assign length_bytes = (OFF_W + 1)'({length, 3'b000});
  assign used = (alloc >= tail) ? {1'b0, alloc - tail} : {1'b0, alloc} + {1'b0, size} - {1'b0, tail};
  assign to_end = {1'b0, size} - {1'b0, alloc};
  assign need_pad = (length_bytes > to_end);
  assign need = need_pad ? length_bytes + to_end : length_bytes;
  assign fits = (used + need + (OFF_W + 1)'(8) <= {1'b0, size});
  assign is_shot = DROP_SHOTS && (issue_header.kind == REC_SHOT);
  assign can_open = !rec_active && !drop_active && (avail != '0) && !failed && !discard && issue_enable;
  assign open = can_open && fits;
  assign drop_open = can_open && !fits && is_shot;
  assign start_offset = need_pad ? '0 : alloc;
  assign end_sum = {1'b0, start_offset} + length_bytes;

  // BURST REQUEST
  // The burst length is registered to keep it off the path through the
  // address arbiter. After any change of the record state the register is
  // one cycle stale, so the request waits for one cycle.
  logic [                        LEN_W-1:0] next_len;
  logic [                        LEN_W-1:0] burst_len;
  logic [                              9:0] to_page;  // beats left before the 4 KB boundary
  logic                                     burst_last;
  logic                                     len_fresh;
  logic                                     track_ready;
  logic [(PTR_W > LEN_W ? PTR_W : LEN_W):0] avail_wide;

  assign to_page = 10'd512 - {1'b0, rec_addr[11:3]};
  always_comb begin
    next_len = LEN_W'(AXI_MAX_BURST);
    if ({1'b0, rec_left} < 10'(next_len)) begin
      next_len = LEN_W'(rec_left);
    end
    if (to_page < 10'(next_len)) begin
      next_len = LEN_W'(to_page);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_len  <= '0;
      burst_last <= 1'b0;
      len_fresh  <= 1'b0;
    end else begin
      burst_len  <= next_len;
      burst_last <= (9'(next_len) == rec_left);
      len_fresh  <= !(open || req_grant || discard);
    end
  end

  assign avail_wide = $bits(avail_wide)'(avail);

  assign req_valid = rec_active && len_fresh && !discard && track_ready &&
      (pad_pending || (avail_wide >= $bits(
      avail_wide
  )'(burst_len)));
  assign req_addr = pad_pending ? pad_addr : rec_addr;
  assign req_len = pad_pending ? LEN_W'(1) : burst_len;
  assign req_pad = pad_pending;
  assign req_pad_len = pad_words;
  assign req_header = rec_first && !pad_pending;
  assign req_seq = rec_seq;

  assign claim = req_grant && !pad_pending;
  assign skip = drop_active && (rd_ptr == issue_ptr) && (avail != '0) && !discard;

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      issue_ptr <= '0;
    end else begin
      if (discard) begin
        wr_ptr <= issue_ptr;
      end else if (push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (claim) begin
        issue_ptr <= issue_ptr + (PTR_W + 1)'(burst_len);
      end else if (skip) begin
        issue_ptr <= issue_ptr + 1'b1;
      end
      if (beat_pop || skip) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
    end
  end

  // OUTSTANDING BURSTS
  track_t                             track_in;
  track_t                             track_out;
  logic                               track_valid;
  logic   [$clog2(OUTSTANDING+1)-1:0] track_count;
  logic                               track_pop;

  assign track_in.addr = req_addr;
  assign track_in.last = !pad_pending && burst_last;
  assign track_in.end_offset = rec_end;
  assign track_pop = resp_valid && track_valid;

  lr_fifo #(
      .WIDTH(TRACK_W),
      .DEPTH(OUTSTANDING)
  ) u_track (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (req_grant),
      .in_ready (track_ready),
      .in_data  (track_in),
      .out_valid(track_valid),
      .out_ready(track_pop),
      .out_data (track_out),
      .count    (track_count)
  );

  // STALE BURSTS
  // A halt or an init gives up every burst still waiting for its response.
  // They sit at the front of the tracking FIFO, so a count of them is exact
  // however many halts come before the bus answers.
  logic               [COUNT_W-1:0] stale;
  logic                             stale_front;

  assign stale_front = (stale != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale <= '0;
    end else if (discard) begin
      stale <= track_count - COUNT_W'(track_pop);
    end else if (track_pop && stale_front) begin
      stale <= stale - 1'b1;
    end
  end

  logic resp_ok;
  logic commit;
  logic fail_now;

  assign resp_ok  = (resp == AXI_OKAY);
  assign commit   = track_pop && resp_ok && track_out.last && !stale_front && !failed && !discard;
  assign fail_now = track_pop && !resp_ok && !stale_front && !discard;

  // RECORD SEQUENCING
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_active  <= 1'b0;
      rec_first   <= 1'b0;
      pad_pending <= 1'b0;
      rec_left    <= '0;
      rec_addr    <= '0;
      pad_addr    <= '0;
      pad_words   <= '0;
      rec_end     <= '0;
      rec_seq     <= '0;
      drop_active <= 1'b0;
      drop_left   <= '0;
      alloc       <= '0;
      alloc_seq   <= '0;
      head        <= '0;
      head_seq    <= '0;
      failed      <= 1'b0;
    end else if (init) begin
      rec_active  <= 1'b0;
      pad_pending <= 1'b0;
      drop_active <= 1'b0;
      alloc       <= '0;
      alloc_seq   <= '0;
      head        <= '0;
      head_seq    <= '0;
      failed      <= 1'b0;
    end else begin
      // Open the record at the issue pointer
      if (open) begin
        rec_active  <= 1'b1;
        rec_first   <= 1'b1;
        pad_pending <= need_pad;
        rec_left    <= length;
        rec_addr    <= base + AXI_ADDR_W'(start_offset);
        pad_addr    <= base + AXI_ADDR_W'(alloc);
        pad_words   <= to_end[10:3];
        rec_end     <= (end_sum == {1'b0, size}) ? '0 : end_sum[OFF_W-1:0];
        rec_seq     <= alloc_seq;
        alloc       <= (end_sum == {1'b0, size}) ? '0 : end_sum[OFF_W-1:0];
        alloc_seq   <= alloc_seq + 1'b1;
      end

      if (drop_open) begin
        drop_active <= 1'b1;
        drop_left   <= length;
      end else if (skip) begin
        drop_active <= (drop_left != 9'd1);
        drop_left   <= drop_left - 1'b1;
      end

      // Claim bursts
      if (req_grant) begin
        if (pad_pending) begin
          pad_pending <= 1'b0;
        end else begin
          rec_first <= 1'b0;
          rec_left  <= rec_left - 9'(burst_len);
          rec_addr  <= rec_addr + AXI_ADDR_W'({burst_len, 3'b000});
          if (burst_last) begin
            rec_active <= 1'b0;
          end
        end
      end

      // Responses
      if (commit) begin
        head     <= track_out.end_offset;
        head_seq <= head_seq + 1'b1;
      end
      if (fail_now) begin
        failed <= 1'b1;
      end

      // A failed record and everything issued after it are given up. Once
      // their responses are in, placement restarts at the head, so the next
      // record takes the failed record's space and sequence number.
      if (failed && !fail_now && (track_count == '0) && !rec_active) begin
        failed    <= 1'b0;
        alloc     <= head;
        alloc_seq <= head_seq;
      end

      // Halt drops every record that has not moved the head, issued or not,
      // and placement restarts at the head
      if (halt) begin
        drop_active <= 1'b0;
        rec_active  <= 1'b0;
        pad_pending <= 1'b0;
        failed      <= 1'b0;
        alloc       <= head;
        alloc_seq   <= head_seq;
      end
    end
  end

  // RESPONSE TIMER
  logic [15:0] timer;

  always_ff @(posedge clk) begin
    if (!rst_n || !track_valid || track_pop) begin
      timer <= '0;
    end else if (timer != 16'hFFFF) begin
      timer <= timer + 1'b1;
    end
  end

  assign timeout = (bus_timeout != '0) && (timer >= bus_timeout);

  // STATUS
  assign idle = (held == '0) && !rec_active && !drop_active && !track_valid;
  assign error = track_pop && !resp_ok && !stale_front;  // given-up bursts belong to an ended job
  assign error_resp = resp;
  assign error_addr = track_out.addr;
  assign shot_drop = drop_open;

endmodule
