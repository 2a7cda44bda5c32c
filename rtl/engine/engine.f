rtl/engine/hd_scan_automaton.sv
rtl/engine/hd_scan.sv
rtl/engine/hd_tcp.sv
rtl/engine/hd_engine_queue.sv
rtl/engine/hd_engine_event.sv
rtl/engine/hd_engine_lane.sv
rtl/engine/hd_engine_hit.sv
rtl/engine/hd_engine_cells.sv
rtl/engine/hd_engine_ports.sv
rtl/engine/hd_engine_records.sv
rtl/engine/hd_engine_store.sv
rtl/engine/hd_engine.sv
rtl/engine/hd_engine_hard.sv
rtl/engine/hd_engine_shell.sv
