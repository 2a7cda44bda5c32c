dv/unit/ftab/ftab_flat.sv
