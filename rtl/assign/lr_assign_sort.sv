// Register array of candidates kept sorted by insertion with parallel compare and shift.
module lr_assign_sort
  import lr_pkg::*;
  import lr_assign_pkg::*;
#(
    parameter int unsigned DEPTH = LIST_DEPTH,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    input  logic                        insert,
    input  assign_entry_t               entry,
    output assign_entry_t               entries[DEPTH],
    output logic          [  DEPTH-1:0] filled,
    output logic          [COUNT_W-1:0] count,
    output logic                        full
);

  // PLACE
  // place[i] is set for every slot at or above the insertion point. It is
  // monotonic because the filled part is sorted, and equal keys stay in front
  // of the new entry.
  logic [DEPTH-1:0] place;

  always_comb begin
    for (int index = 0; index < DEPTH; index++) begin
      place[index] = !filled[index] || ($signed(entries[index].cf) > $signed(entry.cf));
    end
  end

  assign full = filled[DEPTH-1];

  // SHIFT
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      filled <= '0;
      count  <= '0;
    end else if (insert && !full) begin
      filled <= {filled[DEPTH-2:0], 1'b1};
      count  <= count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (insert && !full) begin
      if (place[0]) begin
        entries[0] <= entry;
      end
      for (int index = 1; index < DEPTH; index++) begin
        if (place[index-1]) begin
          entries[index] <= entries[index-1];
        end else if (place[index]) begin
          entries[index] <= entry;
        end
      end
    end
  end

endmodule
