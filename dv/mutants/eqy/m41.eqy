# m41: the extra pass of the candidate loop (line == SBUF_LINES) only writes
# elements past the end of its arrays, and those writes are dropped, so the
# module is unchanged. Gold and gate are matched on every name.
[gold]
read_slang -D SYNTHESIS @GOLD@/rtl/common/gl_pkg.sv @GOLD@/rtl/sbuf/gl_sbuf_pkg.sv @GOLD@/rtl/sbuf/gl_sbuf_drain.sv --top gl_sbuf_drain
prep -top gl_sbuf_drain

[gate]
read_slang -D SYNTHESIS @GATE@/rtl/common/gl_pkg.sv @GATE@/rtl/sbuf/gl_sbuf_pkg.sv @GATE@/rtl/sbuf/gl_sbuf_drain.sv --top gl_sbuf_drain
prep -top gl_sbuf_drain

[strategy sat]
use sat
depth 5
