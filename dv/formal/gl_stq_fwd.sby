[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS -D FORMAL gl_pkg.sv gl_stq_pkg.sv gl_stq_fwd.sv gl_formal_reset.sv gl_stq_fwd_env.sv --top gl_stq_fwd_env
prep -top gl_stq_fwd_env

[files]
../../rtl/common/gl_pkg.sv
../../rtl/stq/gl_stq_pkg.sv
../../rtl/stq/gl_stq_fwd.sv
gl_formal_reset.sv
gl_stq_fwd_env.sv
