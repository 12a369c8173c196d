// Flat-port wrapper around the tone table for its unit test.
module tb_lr_tone_table
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                stage_write,
    input  logic [                  SLOT_W-1:0] stage_slot,
    input  logic [                         1:0] stage_field,
    input  logic [                        31:0] stage_wdata,
    input  logic                                host_commit,
    input  logic [               NUM_SLOTS-1:0] host_commit_mask,
    input  logic                                sweep_commit,
    input  logic [                  SLOT_W-1:0] sweep_commit_slot,
    input  tone_entry_t                         sweep_commit_entry,
    input  logic [               NUM_SLOTS-1:0] busy,
    output tone_entry_t [       NUM_SLOTS-1:0] active,
    output logic        [       NUM_SLOTS-1:0] pending
);

  lr_tone_table_if #(.NUM_SLOTS(NUM_SLOTS)) tone_table ();
  lr_pulse_state_if #(.NUM_SLOTS(NUM_SLOTS)) pulse_state ();

  tone_entry_t [NUM_SLOTS-1:0] stage;

  always_comb begin
    tone_table.commit       = sweep_commit;
    tone_table.commit_slot  = sweep_commit_slot;
    tone_table.commit_entry = sweep_commit_entry;
    pulse_state.busy        = busy;
    pulse_state.quiet       = 1'b0;
  end

  assign active  = tone_table.active;
  assign pending = tone_table.pending;

  lr_tone_table #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .stage_write     (stage_write),
      .stage_slot      (stage_slot),
      .stage_field     (stage_field),
      .stage_wdata     (stage_wdata),
      .stage_wstrb     (4'hF),
      .host_commit     (host_commit),
      .host_commit_mask(host_commit_mask),
      .stage           (stage),
      .tone_table      (tone_table.table_side),
      .pulse_state     (pulse_state.sink)
  );

endmodule
