[tasks]
depth3
depth4

[options]
mode prove
depth3: depth 8
depth4: depth 10

[engines]
smtbmc yices

[script]
depth3: read_slang -U SYNTHESIS -D FORMAL gl_fifo.sv gl_formal_reset.sv gl_fifo_env.sv --top gl_fifo_env -G DEPTH=3
depth4: read_slang -U SYNTHESIS -D FORMAL gl_fifo.sv gl_formal_reset.sv gl_fifo_env.sv --top gl_fifo_env -G DEPTH=4
prep -top gl_fifo_env

[files]
../../rtl/common/gl_fifo.sv
gl_formal_reset.sv
gl_fifo_env.sv
