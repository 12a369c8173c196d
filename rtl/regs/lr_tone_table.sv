// Tone table with host staging, pending and active copies per slot.
module lr_tone_table
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input logic clk,
    input logic rst_n,

    // Host staging access
    input logic                 stage_write,
    input logic [   SLOT_W-1:0] stage_slot,
    input logic [          1:0] stage_field,
    input logic [         31:0] stage_wdata,
    input logic [          3:0] stage_wstrb,
    input logic                 host_commit,
    input logic [NUM_SLOTS-1:0] host_commit_mask,

    output tone_entry_t [NUM_SLOTS-1:0] stage,

    lr_tone_table_if.table_side tone_table,
    lr_pulse_state_if.sink      pulse_state
);

  localparam logic [1:0] FIELD_FREQ = 2'd0;
  localparam logic [1:0] FIELD_AMP = 2'd1;
  localparam logic [1:0] FIELD_ANGLE = 2'd2;

  tone_entry_t [NUM_SLOTS-1:0] pending_entry;
  tone_entry_t [NUM_SLOTS-1:0] active_entry;
  logic        [NUM_SLOTS-1:0] pending_flag;

  assign tone_table.active  = active_entry;
  assign tone_table.pending = pending_flag;

  function automatic logic [31:0] merge_bytes(logic [31:0] old_value, logic [31:0] new_value,
                                              logic [3:0] strobe);
    logic [31:0] merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  // STAGING
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (stage_write && (32'(stage_slot) == s)) begin
          case (stage_field)
            FIELD_FREQ: begin
              stage[s].freq <= merge_bytes(stage[s].freq, stage_wdata, stage_wstrb);
            end
            FIELD_AMP: begin
              stage[s].amp <= AMP_W'(merge_bytes(32'(stage[s].amp), stage_wdata, stage_wstrb));
            end
            FIELD_ANGLE: begin
              stage[s].angle <= 16'(merge_bytes(32'(stage[s].angle), stage_wdata, stage_wstrb));
            end
            default: begin
              stage[s].threshold <= merge_bytes(stage[s].threshold, stage_wdata, stage_wstrb);
            end
          endcase
        end
      end
    end
  end

  // PENDING AND ACTIVE
  // A pending entry moves to the active copy in any cycle its slot is not
  // busy. A commit in that same cycle lands in the pending copy and stays
  // pending, so the older entry is still activated first.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_entry <= '0;
      active_entry  <= '0;
      pending_flag  <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (pending_flag[s] && !pulse_state.busy[s]) begin
          active_entry[s] <= pending_entry[s];
          pending_flag[s] <= 1'b0;
        end

        if (host_commit && host_commit_mask[s]) begin
          pending_entry[s] <= stage[s];
          pending_flag[s]  <= 1'b1;
        end else if (tone_table.commit && (32'(tone_table.commit_slot) == s)) begin
          pending_entry[s] <= tone_table.commit_entry;
          pending_flag[s]  <= 1'b1;
        end
      end
    end
  end

endmodule
