rtl/link/bh_link_chk.sv
rtl/link/bh_link_bind.sv
