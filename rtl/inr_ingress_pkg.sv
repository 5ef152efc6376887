// ==============================================================================
// inr_ingress_pkg.sv : ingress slice internal types
// ==============================================================================

package inr_ingress_pkg;

  import inr_pkg::*;

  // ============================================================================
  // Sizes
  // ============================================================================

  localparam int QUARTERS = 4;
  localparam int QUARTER_BYTES = AXIS_KEEP_W / QUARTERS;
  localparam int ENTRY_BYTES = AXIS_KEEP_W;
  localparam int ENTRY_REM_W = $clog2(ENTRY_BYTES) + 1;
  localparam int PAYLOAD_BYTES_W = $clog2(MAX_ELEMENTS * 4) + 1;
  localparam int BEAT_COUNT_W = 6;
  localparam int CHUNK_W = 2;

  // ============================================================================
  // Types
  // ============================================================================

  // Payload queue entry flags. A quarter is missing when bytes inside the
  // element count never arrived.
  typedef struct packed {
    logic                last;
    logic                trunc;
    logic [QUARTERS-1:0] missing;
  } entry_meta_t;

  // Release-side view of an accepted header
  typedef struct packed {
    logic                  payload;
    dtype_e                dtype;
    op_e                   op;
    beat_idx_t             last_beat;
    logic [LANE_IDX_W-1:0] endi;
  } ingress_desc_t;

  // Write plan of one beat, from the check stage to the realignment stage
  typedef struct packed {
    logic                   wr_lo;
    logic                   wr_hi;
    logic                   lo_cap;
    logic                   hi_cap;
    logic                   lo_last;
    logic                   trunc;
    logic [ENTRY_REM_W-1:0] rem;
  } write_plan_t;

endpackage
