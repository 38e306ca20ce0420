# M15 is equivalent: the wider cast sign-extends the positive MANT_MAX, so the compare is unchanged
[gold]
read_slang @ROOT@/rtl/common/vb_pkg.sv @ROOT@/rtl/common/vb_sine_pkg.sv @ROOT@/rtl/tint/vb_tint_pkg.sv @ROOT@/rtl/tint/vb_rotate.sv --top vb_rotate
prep -top vb_rotate
memory_map
opt_clean

[gate]
read_slang @ROOT@/rtl/common/vb_pkg.sv @ROOT@/rtl/common/vb_sine_pkg.sv @ROOT@/rtl/tint/vb_tint_pkg.sv @GATE@ --top vb_rotate
prep -top vb_rotate
memory_map
opt_clean

[strategy sat]
use sat
depth 5
