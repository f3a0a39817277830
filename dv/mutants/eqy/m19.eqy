# m19: the reset value of cand_r is never seen, because LS2 valid comes from a
# flop that is reset in the same cycle. Only the ports and the LS3 flops are
# matched, so cand_r and the LS2 valid flop fall inside the partitions, which
# ABC's PDR proves without a depth bound.
[gold]
read_slang -D SYNTHESIS @GOLD@/rtl/common/gl_pkg.sv @GOLD@/rtl/stq/gl_stq_pkg.sv @GOLD@/rtl/stq/gl_stq_fwd.sv @GOLD@/dv/mutants/eqy/gl_stq_fwd_env.sv --top gl_stq_fwd_env
prep -top gl_stq_fwd_env

[gate]
read_slang -D SYNTHESIS @GATE@/rtl/common/gl_pkg.sv @GATE@/rtl/stq/gl_stq_pkg.sv @GATE@/rtl/stq/gl_stq_fwd.sv @GATE@/dv/mutants/eqy/gl_stq_fwd_env.sv --top gl_stq_fwd_env
prep -top gl_stq_fwd_env

[match *]
nodefault
gold-match i_*
gold-match o_*
gold-match *sel_r*
gold-match *fwd_mask_r*

[collect *]
group o_*
group *sel_r*
group *fwd_mask_r*

[strategy pdr]
use sby
engine abc pdr
