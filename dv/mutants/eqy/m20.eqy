# m20: the reset value of mask_r is seen only in the first cycle after reset,
# when LS3 is not valid, because LS3 valid follows an LS2 valid flop that is
# reset in the same cycle. Only the ports of gl_sbuf_fwd_env are matched, so
# mask_r and the valid flops fall inside the partitions, which ABC's PDR proves
# without a depth bound.
[gold]
read_slang -D SYNTHESIS @GOLD@/rtl/common/gl_pkg.sv @GOLD@/rtl/sbuf/gl_sbuf_pkg.sv @GOLD@/rtl/sbuf/gl_sbuf_fwd.sv @GOLD@/dv/mutants/eqy/gl_sbuf_fwd_env.sv --top gl_sbuf_fwd_env
prep -top gl_sbuf_fwd_env

[gate]
read_slang -D SYNTHESIS @GATE@/rtl/common/gl_pkg.sv @GATE@/rtl/sbuf/gl_sbuf_pkg.sv @GATE@/rtl/sbuf/gl_sbuf_fwd.sv @GATE@/dv/mutants/eqy/gl_sbuf_fwd_env.sv --top gl_sbuf_fwd_env
prep -top gl_sbuf_fwd_env

[match *]
nodefault
gold-match i_*
gold-match o_*

[collect *]
group o_*

[strategy pdr]
use sby
engine abc pdr
