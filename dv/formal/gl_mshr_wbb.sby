[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS -D FORMAL gl_pkg.sv gl_mshr_pkg.sv gl_mshr_wbb.sv gl_formal_reset.sv gl_mshr_wbb_env.sv --top gl_mshr_wbb_env
prep -top gl_mshr_wbb_env

[files]
../../rtl/common/gl_pkg.sv
../../rtl/mshr/gl_mshr_pkg.sv
../../rtl/mshr/gl_mshr_wbb.sv
gl_formal_reset.sv
gl_mshr_wbb_env.sv
