// =============================================================================
// hd_slot_note_if.sv: slot ownership changes for the timer wheel
// =============================================================================

interface hd_slot_note_if;
  import hd_pkg::*;

  logic                              valid;
  logic                              ready;
  hd_slot_note_t                     note;
  // The wheel's current stamp, which the flow table writes with each key line
  logic          [TIMER_STAMP_W-1:0] stamp;

  modport src(output valid, output note, input ready, input stamp);
  modport dst(input valid, input note, output ready, output stamp);
endinterface
