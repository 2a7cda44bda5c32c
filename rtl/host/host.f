rtl/host/hd_host_count.sv
rtl/host/hd_host_csr.sv
rtl/host/hd_host_load.sv
rtl/host/hd_host_evt.sv
rtl/host/hd_host_hit.sv
rtl/host/hd_host_ring.sv
rtl/host/hd_host.sv
