// Sorted candidate entries and record layout of the bin assigner.
package lr_assign_pkg;
  import lr_pkg::*;

  localparam int unsigned LIST_DEPTH = MAX_CANDIDATES;
  localparam int unsigned REC_ASSIGN_WORDS = 3;
  localparam int unsigned EXPECTED_W = 7;
  localparam int unsigned GRID_W = 15;  // global grid index, up to 16 x 1,024
  localparam int unsigned WINDOW_HALF = RESEARCH_POINTS / 2;
  localparam int unsigned DIST_W = FREQ_W + 1;
  localparam int unsigned KEEP_KEY_W = MAG_W + 1;  // re-search bit above the prominence

  // One candidate in the sorted list
  typedef struct packed {
    logic [FREQ_W-1:0] cf;        // rounded candidate frequency word, the sort key
    logic [FREQ_W-1:0] freq;
    logic [FRAC_W-1:0] frac;
    logic [15:0]       width;
    logic [MAG_W-1:0]  prominence;
    cand_flags_t       flags;
    logic [SLOT_W-1:0] slot;
    logic              research;  // found by the re-search pass
  } assign_entry_t;

  // Outcome flags, the information field of an ASSIGN record header
  typedef struct packed {
    logic [4:0] reserved;
    logic       from_research;
    logic       researched;
    logic       no_slot;
    logic       unreliable;
    logic       spacing;
    logic       wide;
    logic       merged;
    logic       extra;
    logic       missing;
    logic       assigned;
    logic       matched;
  } outcome_t;

  // Spacing test: (later - earlier) mod 2^32 compared unsigned
  function automatic logic spacing_ok(logic [FREQ_W-1:0] later, logic [FREQ_W-1:0] earlier,
                                      logic [FREQ_W-1:0] min_spacing);
    logic [FREQ_W-1:0] gap;
    gap = later - earlier;
    return gap >= min_spacing;
  endfunction

endpackage
