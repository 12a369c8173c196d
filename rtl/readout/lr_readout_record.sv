// Shot record queue of two records and its serializer toward the readout ring.
module lr_readout_record
  import lr_pkg::*;
#(
    parameter  int unsigned NUM_SLOTS = 16,
    localparam int unsigned VALUE_W   = 32
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Ended acquisition with its record bit
    input logic                                     push,
    input logic        [    TAG_W-1:0]              tag,
    input logic        [         15:0]              shot,
    input logic        [FB_MASK_W-1:0]              states,
    input logic        [NUM_SLOTS-1:0]              slots,
    input logic                                     integrals,
    input logic signed [NUM_SLOTS-1:0][VALUE_W-1:0] rotated_re,
    input logic signed [NUM_SLOTS-1:0][VALUE_W-1:0] rotated_im,

    output logic idle,
    output logic dropped_now, // a record found the queue full

    lr_stream_if.source records
);

  localparam int unsigned DEPTH = 2;
  localparam int unsigned BASE_WORDS = 2;  // header and state word
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned INDEX_W = $clog2(NUM_SLOTS);

  typedef struct packed {
    logic [TAG_W-1:0]                    tag;
    logic [15:0]                         shot;
    logic [7:0]                          dropped;
    logic [7:0]                          length;
    logic [FB_MASK_W-1:0]                states;
    logic [NUM_SLOTS-1:0]                slots;
    logic [NUM_SLOTS-1:0]                listed;   // slots whose integrals follow
    logic [NUM_SLOTS-1:0][2*VALUE_W-1:0] values;
  } shot_t;

  // QUEUE
  shot_t               entry;
  shot_t               head;
  logic                queue_ready;
  logic                head_valid;
  logic                pop;
  logic  [COUNT_W-1:0] queue_count;
  logic  [        7:0] dropped;

  always_comb begin
    entry         = '0;
    entry.tag     = tag;
    entry.shot    = shot;
    entry.dropped = dropped;
    entry.states  = states;
    entry.slots   = slots;
    entry.listed  = integrals ? slots : '0;
    entry.length  = 8'(BASE_WORDS + $countones(entry.listed));
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      entry.values[slot] = {rotated_im[slot], rotated_re[slot]};
    end
  end

  lr_fifo #(
      .WIDTH($bits(shot_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (push),
      .in_ready (queue_ready),
      .in_data  (entry),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head),
      .count    (queue_count)
  );

  // A record that finds the queue full is counted into the next one that fits.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropped <= '0;
    end else if (push && queue_ready) begin
      dropped <= '0;
    end else if (push && (dropped != '1)) begin
      dropped <= dropped + 1'b1;
    end
  end

  assign idle        = (queue_count == '0);
  assign dropped_now = push && !queue_ready;

  // SERIALIZER
  typedef enum logic [1:0] {
    BEAT_HEADER,
    BEAT_STATES,
    BEAT_VALUES
  } beat_e;

  beat_e                       beat;
  logic        [NUM_SLOTS-1:0] remaining;
  logic        [NUM_SLOTS-1:0] lowest;
  logic        [  INDEX_W-1:0] value_slot;
  rec_header_t                 header;
  logic                        send;
  logic                        record_last;

  assign lowest = remaining & (~remaining + 1'b1);

  always_comb begin
    value_slot = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (lowest[slot]) begin
        value_slot = INDEX_W'(slot);
      end
    end
  end

  always_comb begin
    header        = '0;
    header.kind   = REC_SHOT;
    header.length = head.length;
    header.tag    = head.tag;
    header.aux    = head.dropped;
    header.info   = head.shot;
  end

  always_comb begin
    records.valid = head_valid;
    records.data  = '0;
    record_last   = 1'b0;
    case (beat)
      BEAT_HEADER: begin
        records.data.data = header;
      end
      BEAT_STATES: begin
        records.data.data = {32'b0, 16'(head.slots), head.states};
        record_last = (head.listed == '0);
      end
      default: begin
        records.data.data = head.values[value_slot];
        record_last = (remaining == lowest);
      end
    endcase
    records.data.last = record_last;
  end

  assign send = records.valid && records.ready;
  assign pop  = send && record_last;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      beat      <= BEAT_HEADER;
      remaining <= '0;
    end else if (send) begin
      case (beat)
        BEAT_HEADER: begin
          beat      <= BEAT_STATES;
          remaining <= head.listed;
        end
        BEAT_STATES: begin
          beat <= record_last ? BEAT_HEADER : BEAT_VALUES;
        end
        default: begin
          remaining <= remaining & ~lowest;
          beat      <= record_last ? BEAT_HEADER : BEAT_VALUES;
        end
      endcase
    end
  end

endmodule
