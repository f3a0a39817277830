[tasks]
youngest
older
youngest_small
older_small

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
youngest: read_slang -U SYNTHESIS -D FORMAL gl_pkg.sv gl_stq_pkg.sv gl_stq_fwd.sv gl_formal_reset.sv gl_stq_fwd_env.sv --top gl_stq_fwd_env
older: read_slang -U SYNTHESIS -D FORMAL gl_pkg.sv gl_stq_pkg.sv gl_stq_fwd.sv gl_formal_reset.sv gl_stq_fwd_env.sv --top gl_stq_fwd_env -G QUEUE_MODEL=1
youngest_small: read_slang -U SYNTHESIS -D FORMAL gl_pkg.sv gl_stq_pkg.sv gl_stq_fwd.sv gl_formal_reset.sv gl_stq_fwd_env.sv --top gl_stq_fwd_env -G ENTRIES=12
older_small: read_slang -U SYNTHESIS -D FORMAL gl_pkg.sv gl_stq_pkg.sv gl_stq_fwd.sv gl_formal_reset.sv gl_stq_fwd_env.sv --top gl_stq_fwd_env -G QUEUE_MODEL=1 -G ENTRIES=12
prep -top gl_stq_fwd_env
youngest: chformal -remove gl_stq_fwd_env/u_fwd.f_no_younger_forward
older: chformal -remove gl_stq_fwd_env/u_fwd.f_pick_youngest
youngest_small: chformal -remove gl_stq_fwd_env/u_fwd.f_no_younger_forward
older_small: chformal -remove gl_stq_fwd_env/u_fwd.f_pick_youngest

[files]
../../rtl/common/gl_pkg.sv
../../rtl/stq/gl_stq_pkg.sv
../../rtl/stq/gl_stq_fwd.sv
gl_formal_reset.sv
gl_stq_fwd_env.sv
