[tasks]
encoding
victim

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS -D FORMAL gl_pkg.sv gl_dc_pkg.sv gl_dc_state.sv gl_formal_reset.sv gl_dc_state_env.sv --top gl_dc_state_env
prep -top gl_dc_state_env
encoding: chformal -remove gl_dc_state_env/u_state.f_victim_unblocked
victim: chformal -remove gl_dc_state_env/u_state.f_state_encoding

[files]
../../rtl/common/gl_pkg.sv
../../rtl/dc/gl_dc_pkg.sv
../../rtl/dc/gl_dc_state.sv
gl_formal_reset.sv
gl_dc_state_env.sv
