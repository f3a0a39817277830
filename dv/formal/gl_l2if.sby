[tasks]
pool15
pool1

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
pool15: read_slang -U SYNTHESIS -D FORMAL gl_pkg.sv gl_fifo.sv gl_l2if.sv gl_formal_reset.sv gl_l2if_env.sv --top gl_l2if_env
pool1: read_slang -U SYNTHESIS -D FORMAL gl_pkg.sv gl_fifo.sv gl_l2if.sv gl_formal_reset.sv gl_l2if_env.sv --top gl_l2if_env -G REQ_POOL=1 -G WB_POOL=1 -G SNP_DAT_POOL=1
prep -top gl_l2if_env

[files]
../../rtl/common/gl_pkg.sv
../../rtl/common/gl_fifo.sv
../../rtl/l2if/gl_l2if.sv
gl_formal_reset.sv
gl_l2if_env.sv
