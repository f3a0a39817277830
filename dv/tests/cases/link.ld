/* Test program layout: text low, data on its own pages, stack inside .bss */
OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x10000;
  .text : {
    *(.text.init)
    *(.text .text.*)
  }
  .rodata : {
    *(.rodata .rodata.* .srodata .srodata.*)
  }

  /* Data never shares a page with code, because QEMU user mode restarts a
     store into a page that holds translated code and the trace would show
     that instruction twice. */
  . = ALIGN(4096);
  .data : {
    *(.data .data.*)
  }
  .sdata : {
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  }
  .sbss : {
    *(.sbss .sbss.*)
  }
  .bss : {
    *(.bss .bss.*)
    *(COMMON)
  }
  _end = .;

  /* Device registers at the base of the I/O region, for programs that define an .io section */
  .io 0x4000000000 (NOLOAD) : {
    *(.io .io.*)
  }

  /DISCARD/ : {
    *(.comment)
    *(.riscv.attributes)
    *(.note .note.*)
    *(.eh_frame .eh_frame_hdr)
  }
}
