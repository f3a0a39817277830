[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -U SYNTHESIS -D FORMAL gl_pkg.sv gl_mshr_pkg.sv gl_mshr_alloc.sv gl_formal_reset.sv gl_mshr_alloc_env.sv --top gl_mshr_alloc_env
prep -top gl_mshr_alloc_env

[files]
../../rtl/common/gl_pkg.sv
../../rtl/mshr/gl_mshr_pkg.sv
../../rtl/mshr/gl_mshr_alloc.sv
gl_formal_reset.sv
gl_mshr_alloc_env.sv
