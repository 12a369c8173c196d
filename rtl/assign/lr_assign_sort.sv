// Register array of candidates kept sorted by insertion, with replacement of the least prominent.
module lr_assign_sort
  import lr_pkg::*;
  import lr_assign_pkg::*;
#(
    parameter  int unsigned DEPTH   = LIST_DEPTH,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned IDX_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             clear,
    input  logic                             insert,
    input  logic                             replace,          // only on a full list
    input  assign_entry_t                    entry,
    output assign_entry_t                    entries[DEPTH],
    output logic          [     DEPTH-1:0]   filled,
    output logic          [   COUNT_W-1:0]   count,
    output logic                             full,
    output logic          [KEEP_KEY_W-1:0]   weakest_key,
    output logic          [     IDX_W-1:0]   weakest_index
);

  // PLACE
  // place[i] is set for every slot at or above the insertion point. It is
  // monotonic because the filled part is sorted, and equal keys stay in front
  // of the new entry.
  logic [DEPTH-1:0] place;
  logic [DEPTH-1:0] place_below;  // place of the entry below, 0 for entry 0
  logic [DEPTH-1:0] place_above;  // place of the entry above, 1 past the end
  logic [DEPTH-1:0] replaced_up;  // at or above the replaced entry
  logic [DEPTH-1:0] replaced_below;
  logic [DEPTH-1:0] take_below;
  logic [DEPTH-1:0] take_above;
  logic [DEPTH-1:0] take_new;
  logic             moves_down;
  logic             take;

  always_comb begin
    for (int index = 0; index < DEPTH; index++) begin
      place[index] = !filled[index] || ($signed(entries[index].cf) > $signed(entry.cf));
      replaced_up[index] = replace && (IDX_W'(index) >= weakest_index);
    end
    place_below    = {place[DEPTH-2:0], 1'b0};
    place_above    = {1'b1, place[DEPTH-1:1]};
    replaced_below = {replaced_up[DEPTH-2:0], 1'b0};
    moves_down     = |(replaced_up & ~place);

    // Without a replacement the entries from the insertion point up move up
    // one place. A replacement below the insertion point moves the entries
    // between them down one place instead, and the new entry lands just
    // below the insertion point.
    take_below = place_below & ~replaced_below;
    take_above = replaced_up & ~place_above;
    take_new   = moves_down ? (~place & place_above) : (place & ~place_below);
  end

  assign full = filled[DEPTH-1];
  assign take = insert && (!full || replace);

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
    if (take) begin
      for (int index = 0; index < DEPTH; index++) begin
        if (take_below[index]) begin
          entries[index] <= entries[(index+DEPTH-1)%DEPTH];
        end else if (take_above[index]) begin
          entries[index] <= entries[(index+1)%DEPTH];
        end else if (take_new[index]) begin
          entries[index] <= entry;
        end
      end
    end
  end

  // LEAST PROMINENT ENTRY
  // Entries of the job's own sweep rank below re-search entries, and of two
  // equal keys the lower entry wins. The balanced tree is registered after
  // half of its levels and after the last one.
  localparam int unsigned LEVELS = IDX_W;
  localparam int unsigned FIRST_LEVELS = LEVELS / 2;

  typedef struct packed {
    logic [KEEP_KEY_W-1:0] key;
    logic [IDX_W-1:0]      index;
  } rank_t;

  function automatic rank_t weaker(rank_t lower, rank_t upper);
    return (upper.key < lower.key) ? upper : lower;
  endfunction

  rank_t tree      [LEVELS+1][DEPTH];
  rank_t mid_rank  [DEPTH >> FIRST_LEVELS];
  rank_t weakest;

  always_comb begin
    for (int level = 0; level <= LEVELS; level++) begin
      for (int node = 0; node < DEPTH; node++) begin
        tree[level][node] = '0;
      end
    end
    for (int node = 0; node < DEPTH; node++) begin
      tree[0][node].key   = {entries[node].research, entries[node].prominence};
      tree[0][node].index = IDX_W'(node);
    end
    for (int level = 1; level <= FIRST_LEVELS; level++) begin
      for (int node = 0; node < (DEPTH >> level); node++) begin
        tree[level][node] = weaker(tree[level-1][2*node], tree[level-1][2*node+1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int node = 0; node < (DEPTH >> FIRST_LEVELS); node++) begin
      mid_rank[node] <= tree[FIRST_LEVELS][node];
    end
  end

  rank_t upper_tree[LEVELS-FIRST_LEVELS+1][DEPTH >> FIRST_LEVELS];

  always_comb begin
    for (int level = 0; level <= LEVELS - FIRST_LEVELS; level++) begin
      for (int node = 0; node < (DEPTH >> FIRST_LEVELS); node++) begin
        upper_tree[level][node] = '0;
      end
    end
    for (int node = 0; node < (DEPTH >> FIRST_LEVELS); node++) begin
      upper_tree[0][node] = mid_rank[node];
    end
    for (int level = 1; level <= LEVELS - FIRST_LEVELS; level++) begin
      for (int node = 0; node < (DEPTH >> (FIRST_LEVELS + level)); node++) begin
        upper_tree[level][node] = weaker(upper_tree[level-1][2*node], upper_tree[level-1][2*node+1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    weakest <= upper_tree[LEVELS-FIRST_LEVELS][0];
  end

  assign weakest_key   = weakest.key;
  assign weakest_index = weakest.index;

endmodule
