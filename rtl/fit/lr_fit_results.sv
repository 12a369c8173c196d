// Per-slot table of the latest fit result of the running job.
module lr_fit_results
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input logic clk,
    input logic rst_n,

          lr_job_if.unit                job,
    input logic                         result_valid,
    input logic            [SLOT_W-1:0] result_slot,
    input fit_result_t                  result,
    input logic                         store_busy,
    input logic                         datapath_busy,
          lr_fit_if.fitter              results
);

  localparam int unsigned SLOT_BITS = $clog2(NUM_SLOTS);

  fit_result_t                 empty;
  fit_result_t [NUM_SLOTS-1:0] table_result;
  logic                        write_in_range;
  logic                        read_in_range;

  always_comb begin
    empty                  = '0;
    empty.status.no_result = 1'b1;
  end

  assign write_in_range = 32'(result_slot) < NUM_SLOTS;
  assign read_in_range  = 32'(results.read_slot) < NUM_SLOTS;

  // TABLE
  // A result in the cycle of a halt belongs to a window that the halt drops.
  always_ff @(posedge clk) begin
    if (!rst_n || job.start) begin
      table_result <= {NUM_SLOTS{empty}};
    end else if (result_valid && write_in_range && !job.halt) begin
      table_result[result_slot[SLOT_BITS-1:0]] <= result;
    end
  end

  // READ PORT
  always_ff @(posedge clk) begin
    if (read_in_range) begin
      results.read_result <= table_result[results.read_slot[SLOT_BITS-1:0]];
    end else begin
      results.read_result <= empty;
    end
  end

  // The store stays busy until the cycle after its window's fit is done, which
  // is after the result was written, so idle never shows a missing result.
  assign results.idle = !store_busy && !datapath_busy;

endmodule
