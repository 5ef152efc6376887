// ==============================================================================
// inr_retx_pkg.sv : timer wheel entries and arming constants
// ==============================================================================

package inr_retx_pkg;

  import inr_pkg::*;

  // ============================================================================
  // Wheel timing
  // ============================================================================

  localparam int SLOT_PERIOD = SLOTS;
  localparam int GROUP_PERIOD = GROUPS;

  // Cycles from a visit's deadline compare to its event on o_timer
  localparam int EVENT_LATENCY = 2;

  // Longest delay that the serial compare still places in the future
  localparam time_t MAX_DELAY = {1'b0, {(TIME_W - 1) {1'b1}}};

  // ============================================================================
  // Wheel entries
  // ============================================================================

  typedef struct packed {
    timer_kind_e kind;
    time_t       deadline;
    gen_t        gen;
    group_t      group;
    seq_t        seq;
  } slot_entry_t;

  typedef struct packed {
    timer_kind_e kind;
    time_t       deadline;
    seq_t        seq;
  } group_entry_t;

endpackage
