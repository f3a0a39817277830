[tasks]
n4
n5

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
n4: read_slang -U SYNTHESIS -D FORMAL gl_rr_arb.sv gl_formal_reset.sv gl_rr_arb_env.sv --top gl_rr_arb_env -G N=4
n5: read_slang -U SYNTHESIS -D FORMAL gl_rr_arb.sv gl_formal_reset.sv gl_rr_arb_env.sv --top gl_rr_arb_env -G N=5
prep -top gl_rr_arb_env

[files]
../../rtl/common/gl_rr_arb.sv
gl_formal_reset.sv
gl_rr_arb_env.sv
