// FIT records of a fit job, one per masked slot, written after the last TRACK record.
module lr_track_fit
  import lr_pkg::*;
#(
    parameter  int unsigned NUM_SLOTS = 16,
    localparam int unsigned BEAT_W    = 3
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic                 start,      // last TRACK record landed
    input logic [NUM_SLOTS-1:0] job_slots,
    input logic [    TAG_W-1:0] tag,

    lr_fit_if.reader fit,

    output logic      record_valid,
    input  logic      record_ready,
    output rec_beat_t record_data,
    output logic      done
);

  typedef enum logic [2:0] {
    FIT_IDLE,
    FIT_WAIT,
    FIT_FETCH,
    FIT_LOAD,
    FIT_SEND,
    FIT_END
  } fit_state_e;

  fit_state_e               state;
  logic        [SLOT_W-1:0] walk;  // slot of the record being handed over
  logic        [SLOT_W-1:0] fetch_slot;  // slot on the read port
  logic                     fetch_more;  // fetch_slot holds a later masked slot
  fit_result_t              result;
  logic        [BEAT_W-1:0] beat;
  logic                     record_last;
  logic                     record_take;

  assign fit.read_slot = fetch_slot;

  // NEXT SLOT SEARCH
  logic [NUM_SLOTS-1:0] later_slots;
  logic [   SLOT_W-1:0] first_slot;
  logic [   SLOT_W-1:0] next_slot;
  logic                 any_later_slot;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      later_slots[slot] = job_slots[slot] && (SLOT_W'(slot) > fetch_slot);
    end
    first_slot = '0;
    next_slot  = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (job_slots[slot]) begin
        first_slot = SLOT_W'(slot);
      end
      if (later_slots[slot]) begin
        next_slot = SLOT_W'(slot);
      end
    end
    any_later_slot = (later_slots != '0);
  end

  // CONTROL
  // The next slot's result is read while the current record is handed over,
  // so the records follow each other without a gap.
  assign record_last = (beat == BEAT_W'(REC_FIT_WORDS - 1));
  assign record_take = record_valid && record_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state        <= FIT_IDLE;
      walk         <= '0;
      fetch_slot   <= '0;
      fetch_more   <= 1'b0;
      result       <= '0;
      beat         <= '0;
      record_valid <= 1'b0;
      done         <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        FIT_IDLE: begin
          if (start) begin
            state <= FIT_WAIT;
          end
        end

        FIT_WAIT: begin
          fetch_slot <= first_slot;
          if (fit.idle) begin
            state <= FIT_FETCH;
          end
        end

        FIT_FETCH: begin
          state <= FIT_LOAD;
        end

        FIT_LOAD: begin
          state        <= FIT_SEND;
          result       <= fit.read_result;
          walk         <= fetch_slot;
          beat         <= '0;
          record_valid <= 1'b1;
          fetch_more   <= any_later_slot;
          fetch_slot   <= next_slot;
        end

        FIT_SEND: begin
          if (record_take) begin
            if (!record_last) begin
              beat <= beat + 1'b1;
            end else if (fetch_more) begin
              result     <= fit.read_result;
              walk       <= fetch_slot;
              beat       <= '0;
              fetch_more <= any_later_slot;
              fetch_slot <= next_slot;
            end else begin
              record_valid <= 1'b0;
              done         <= 1'b1;
              state        <= FIT_END;
            end
          end
        end

        default: ;
      endcase
    end
  end

  // RECORD
  rec_header_t header;
  logic [63:0] word;

  always_comb begin
    header        = '0;
    header.kind   = REC_FIT;
    header.length = 8'(REC_FIT_WORDS);
    header.tag    = tag;
    header.aux    = 8'(walk);
    header.info   = {6'b0, result.window, result.status};
  end

  always_comb begin
    word = '0;
    case (beat)
      3'd0: word = 64'(header);
      3'd1: begin
        word[31:0]  = result.f0_word;
        word[47:32] = result.f0_frac;
        word[58:48] = result.points;
      end
      3'd2: word = {result.qc, result.ql};
      3'd3: word = {result.phi, result.qi};
      3'd4: begin
        word[31:0]  = result.diameter;
        word[55:32] = result.p_mag;
      end
      3'd5: begin
        word[31:0]  = result.residual;
        word[55:32] = result.radius;
      end
      default: begin
        word[63:40] = result.centre_i;
        word[39:16] = result.centre_q;
        word[15:8]  = result.exp;
      end
    endcase
  end

  assign record_data.data = word;
  assign record_data.last = record_last;

endmodule
