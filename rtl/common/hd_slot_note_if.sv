// =============================================================================
// hd_slot_note_if.sv: slot ownership changes for the timer wheel
// =============================================================================

interface hd_slot_note_if;
  import hd_pkg::*;

  logic          valid;
  logic          ready;
  hd_slot_note_t note;

  modport src(output valid, output note, input ready);
  modport dst(input valid, input note, output ready);
endinterface
