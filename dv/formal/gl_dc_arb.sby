[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS -D FORMAL gl_pkg.sv gl_dc_pkg.sv gl_dc_arb.sv gl_formal_reset.sv gl_dc_arb_env.sv --top gl_dc_arb_env
prep -top gl_dc_arb_env

[files]
../../rtl/common/gl_pkg.sv
../../rtl/dc/gl_dc_pkg.sv
../../rtl/dc/gl_dc_arb.sv
gl_formal_reset.sv
gl_dc_arb_env.sv
