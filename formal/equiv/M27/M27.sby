# M27 is equivalent from reset: a valid kernel centre lies below 2^17, so the narrower cast keeps the
# divisor, and any other centre clears the result through the valid flag (unbounded, PDR)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS --top m27_miter vb_pkg.sv vb_tapest_pkg.sv vb_tapest_recip.sv vb_tapest_recip_gate.sv m27_miter.sv
prep -top m27_miter

[files]
@ROOT@/rtl/common/vb_pkg.sv
@ROOT@/rtl/tapest/vb_tapest_pkg.sv
@ROOT@/rtl/tapest/vb_tapest_recip.sv
@GATE@
@HERE@/m27_miter.sv
