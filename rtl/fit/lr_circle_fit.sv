// Circle fit of the windows of a fit job, one result per slot for the FIT records.
module lr_circle_fit
  import lr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 16
) (
    input logic clk,
    input logic rst_n,

          lr_job_if.unit       job,
          lr_stream_if.monitor points,      // norm_point_t
    input point_word_t         point_word,  // z1 of the point on points
          lr_fit_if.fitter     results
);

  // WINDOW HAND-OFF
  logic                     window_valid;
  logic                     window_ready;
  fit_window_t              window;
  logic                     pass_start;
  logic                     pass_ends;
  logic                     pass_valid;
  fit_point_t               pass_point;
  logic                     window_done;
  logic                     store_busy;

  // RESULTS
  logic                     result_valid;
  logic        [SLOT_W-1:0] result_slot;
  fit_result_t              result;
  logic                     datapath_busy;

  lr_fit_store #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .job         (job),
      .points      (points),
      .point_word  (point_word),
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

  lr_fit_datapath u_datapath (
      .clk         (clk),
      .rst_n       (rst_n),
      .job         (job),
      .window_valid(window_valid),
      .window_ready(window_ready),
      .window      (window),
      .pass_start  (pass_start),
      .pass_ends   (pass_ends),
      .pass_valid  (pass_valid),
      .pass_point  (pass_point),
      .window_done (window_done),
      .result_valid(result_valid),
      .result_slot (result_slot),
      .result      (result),
      .busy        (datapath_busy)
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
      .datapath_busy(datapath_busy),
      .results      (results)
  );

endmodule
