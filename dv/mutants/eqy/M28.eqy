# M28: the head-of-list loop builds one compare past ENTRIES. Its only write
# is to head_hit[ENTRIES], outside the vector, so nothing changes.

[gold]
read_slang -G ENTRIES=12 -G IDX_W=4 -G SF_SETS=16 -G SF_WAYS=4 --top bh_trk_pins rtl/pkg/bh_pkg.sv rtl/trk/bh_trk_pkg.sv rtl/trk/bh_trk_first.sv rtl/trk/bh_trk_pins.sv
prep -top bh_trk_pins
memory_map

[gate]
read_slang -Wno-error=index-oob -G ENTRIES=12 -G IDX_W=4 -G SF_SETS=16 -G SF_WAYS=4 --top bh_trk_pins rtl/pkg/bh_pkg.sv rtl/trk/bh_trk_pkg.sv rtl/trk/bh_trk_first.sv build/eqy/M28/rtl/trk/bh_trk_pins.sv
prep -top bh_trk_pins
memory_map

[strategy sat]
use sat
depth 10
