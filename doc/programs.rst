Test programs and commit traces
===============================

The top-level testbench runs RISC-V programs through the IFU. Each program is
built with the bare-metal GNU toolchain for RV64GC and run once on QEMU's
``virt`` machine, whose per-instruction execution log is converted into a
commit trace. The backend model replays that trace, checks every delivered
instruction against it, and drives the IFU's privilege and satp inputs from
it. The PMP and PMA inputs come from a configuration file written with the
trace.

The statement of work names Spike's commit log, but Spike is not served as a
package here, so we use QEMU (``qemu-system-riscv64``, Debian package
``qemu-system-misc``) as the reference simulator.

Every program starts from reset at ``0x8000_0000`` in M mode with interrupts
disabled, uses only RV64GC, and ends in M mode with a store to the ``virt``
test device (the finisher at ``0x10_0000``). A program checks its own results
and writes the pass code only when they are correct, and any unexpected trap
writes a fail code. QEMU exits with a non-zero status on a fail code, and the
build then stops.

Outputs
-------

``make programs`` builds every program into ``build/programs/<name>/``, and
``make programs-<name>`` builds one.

=================  ==========================================================
file               contents
=================  ==========================================================
``<name>.elf``     linked program
``<name>.hex``     memory image for ``$readmemh``
``<name>.trace``   commit trace
``<name>.cfg``     PMP and PMA configuration
``<name>.dis``     disassembly, for reading only
``<name>.log``     raw QEMU log, for debugging the converter only
=================  ==========================================================

The build needs ``riscv64-unknown-elf-gcc`` and ``-objdump`` (Debian packages
``gcc-riscv64-unknown-elf`` and ``binutils-riscv64-unknown-elf``),
``qemu-system-riscv64`` and ``python3``. A missing tool stops the build with
an error. The build does not use ``HOME``. The call-graph programs come from a
generator with a fixed seed, so two builds give identical images and traces.

Memory image
------------

The image holds every loadable byte of the ELF, including the page tables of
the programs that use translation. The tables are static data with the A and D
bits already set, so QEMU never writes them and the image stays exact for the
L2 TLB model.

* Words are 64 bits, written as 16 hex digits, one per line.
* A word is little-endian. The byte at the lower address is in bits 7:0.
* An ``@`` line gives the word index of the next word, in hex, relative to the
  base ``0x8000_0000``. Word ``i`` holds physical bytes ``0x8000_0000 + 8*i``
  to ``0x8000_0000 + 8*i + 7``.
* Gaps are skipped with a new ``@`` line, and words the image does not name
  must read as zero.
* Every image lies below ``0x8100_0000`` (word index below ``0x20_0000``).
  Only far_dispatch uses more than the first 4 MiB, so the testbench keeps
  the image in a sparse memory.

Example::

    @00000000
    2e01011300004117
    @00030000
    0000000020061001

An image below ``0x8040_0000`` fits a memory declared as
``logic [63:0] mem [0:(1<<19)-1]``, loaded with ``$readmemh("vm_sv39.hex", mem)``.

Commit trace
------------

The trace is a text file with one record per line. A line starts with a
one-letter record kind, followed by fields separated by single spaces. Numbers
are hex without a prefix, except the privilege, which is one decimal digit
(0 for U, 1 for S, 3 for M). A reader takes the kind with ``%s`` and then the
fields of that kind, for example ``$fscanf(fd, "%d %h %h", priv, pc, bits)``
after an ``I``.

====  ===========================================  ============================
kind  fields                                       meaning
====  ===========================================  ============================
I     priv, pc, bits                               instruction retired
X     priv, pc, bits, cause, tval, handler         synchronous exception
P     priv                                         privilege change
S     satp                                         satp change
====  ===========================================  ============================

The pc, tval, handler and satp fields have 16 digits and cause has 2. The bits
field has 4 digits for a compressed instruction and 8 for a 32-bit one, and
bits 1:0 tell them apart as usual. Records are in commit order:

* ``I`` gives the instruction bits as fetched. The pc is virtual whenever
  translation is on.
* ``X`` is an instruction that did not retire because it raised an exception,
  and the next ``I`` or ``X`` record is at the handler. For an instruction
  fetch fault (cause 1 or 12) nothing was fetched and bits is ``00000000``.
  For every other cause (``ecall``, ``ebreak``, an illegal instruction) bits
  hold the instruction as fetched. A 32-bit instruction whose upper half
  faults has the pc of its first byte and the tval of its upper half, which is
  the start of the next page or of the denied PMP region.
* ``P`` follows the record that changed the privilege (an ``X`` record, or the
  ``I`` record of an ``mret`` or ``sret``). Every later record runs at the new
  privilege.
* ``S`` follows the ``I`` record of the CSR instruction that wrote satp, and
  every later record uses the new value. satp is zero at reset. When a
  trap handler writes satp, the ``S`` record follows that write in the handler.

The trace ends with the ``I`` record of the finisher store. Fence instructions
(``fence.i`` and ``sfence.vma``) are ordinary ``I`` records, and the backend
model recognises them by their bits. Example lines from vm_sv39 and pagecross::

    I 3 0000000080000000 00004117
    I 3 0000000080000090 18029073
    S 8000100000080180
    I 3 00000000800000b8 30200073
    P 1
    I 1 0000000000400ffc 0001
    X 1 0000000000400ffe 00000000 0c 0000000000401000 00000000800000d0
    I 1 0000000000402ffe 8082
    X 1 0000000080000208 00000073 09 0000000000000000 00000000800000b8
    P 3

Configuration file
------------------

``<name>.cfg`` has one entry per line, a keyword followed by its fields:

* ``pmp <index> <cfg> <addr>`` gives PMP entry ``index`` (decimal, 0 to 15),
  its 8-bit configuration in hex (R, W, X, A and L as in ``pmpcfg``) and its
  ``pmpaddr`` value in hex (address bits 55:2). All 16 entries are listed, and
  unused ones are zero.
* ``pma <base> <size> <x> <c>`` gives a PMA region with a 4 KiB-aligned base
  and a size in hex, and the executable and cacheable bits. There are 1 to 8
  regions and they do not overlap. An address in no region is neither
  executable nor cacheable.

The PMP entries are the values that the program writes before it first leaves
M mode, taken from QEMU's CSR write events, and the converter fails if a
program writes PMP later. The testbench drives them from reset. This gives the
same fetch results as the program's own order of writes, because no program
fetches from a region whose PMP result changes before its last write. Every
PMP region is 64-byte aligned, to match the IFU's granularity. The PMA regions
are given by the build, and by default RAM (``0x8000_0000``, 128 MiB) is
executable and cacheable. Example from pmpfault::

    pmp 0 99 00000000200641ff
    pmp 1 19 00000000200645ff
    pmp 5 1f 003fffffffffffff
    pma 0000000080000000 0000000000196000 1 1
    pma 0000000080196000 0000000000001000 1 0
    pma 0000000080197000 0000000007e69000 1 1

Building and checking
---------------------

``make test-programs`` builds everything and checks every trace, printing one
PASS or FAIL line per program, and fails when the build fails. A trace passes
when:

* it is not empty, starts at ``0x8000_0000`` in M mode, and ends with the
  finisher store in M mode (the build has already required QEMU to exit with
  the pass code);
* the bits of every ``I`` and ``X`` record equal the image at its pc, where a
  virtual pc is translated by walking the page tables in the image and every
  fetch is checked against the PMP and PMA of the ``.cfg`` file;
* every fetch fault is one that this walk and these checks also give, with the
  same cause and tval;
* every pc follows from the record before it, so a record that is not a jump,
  taken branch, ``mret``, ``sret`` or exception is followed by the next
  sequential pc, and a direct jump or branch goes to its target;
* privilege and satp change only where the format allows.

The checker is written from the privileged specification and is separate from
the converter. None of the programs modify their own code, so the image holds
the fetched bits for every pc.

``CALLGRAPH512_CALLS`` sets the number of calls in callgraph512. The default,
1024, visits the 512 KiB of code twice in about 100,000 instructions. A larger
value gives the long run for the prefetch target, for example ``make programs
CALLGRAPH512_CALLS=10240`` for twenty visits. We ran that once, and its trace
of 1,001,999 instructions was built in 13 seconds and passed the check.

How a trace is made
-------------------

QEMU runs with one instruction per translation block and without block
chaining, and logs translated code, every executed block and every exception
(``-d in_asm,exec,nochain,int``). The programs that leave M mode also log the
CPU state before every instruction (``-d cpu``) and the PMP CSR write events.
The converter works as follows:

* Instruction bits come from the translation of each block. QEMU shares one
  block between virtual aliases of a physical page, so a block is found by its
  host address and not by its pc.
* The privilege comes from bits 23:22 of the block flags in QEMU 10. After an
  ``mret`` or ``sret`` it is also taken from ``mstatus``, and the two must
  agree. A change of QEMU version that moves the field fails the conversion.
* An exception whose pc is the block just executed did not retire. One at
  another pc is a fetch fault, and its handler is the next block executed.
* satp comes from the CPU state after each satp write.
* The boot ROM code before ``0x8000_0000`` and the instructions that QEMU
  runs after the finisher store, before it stops, are dropped.

Programs
--------

The physical layout is shared. The main program lies from ``0x8000_0000``,
page tables from ``0x8018_0000``, 4 KiB code pages from ``0x8019_0000``,
the 2 MiB page from ``0x8020_0000`` and code out of the main BTB's reach
from ``0x8080_0000``.

================  =============================================================
program           exercises
================  =============================================================
callgraph         176 KiB of generated functions (180 functions and 16 shared
                  leaves), called directly in a fixed pseudo-random order. Taken
                  jumps skip cold code, so each line is touched for a few
                  instructions.
callgraph512      529 KiB of generated functions (512 functions and 16 leaves),
                  called indirectly through a table in a fixed pseudo-random
                  order, the program of the prefetch target
interp            three bytecode programs (a loop, a subroutine called four
                  times, and Fibonacci numbers) over 16 opcodes, run by a
                  threaded interpreter with one indirect jump per handler
                  through a label table, and by a ``switch`` compiled to a jump
                  table
recursion         non-tail recursion to depths 40, 64, 100, 33, 77 and 48,
                  mutual recursion to depth 90 with two return sites, and tree
                  recursion, three times, so the 32-entry RAS overflows
rvc               in twelve rounds, every RV64C instruction kind, compressed branches and jumps,
                  ``c.ebreak`` with a handler, 32-bit instructions at odd
                  halfwords and across 32-byte and 64-byte boundaries, a jump
                  to the last halfword of a line, and compiled C
vm_sv39           Sv39 with 4 KiB, 2 MiB and 1 GiB pages and a top-half alias,
                  S and U mode, global kernel pages, ASIDs 1 and 2, satp
                  changes with ``sfence.vma`` by ASID and by address, and page
                  faults (unmapped, no X, U page from S, S page from U, an
                  address that is not canonical) that the handler recovers
                  from, all twice
vm_sv48           as vm_sv39 in Sv48, where the non-canonical Sv39 address is a
                  512 GiB page that executes
pagecross         a 32-bit instruction across a page boundary into an unmapped
                  page (skipped once, then mapped by the handler through a new
                  root and retried), one into a page without X, and functions
                  whose last instruction (``c.jr`` or ``jalr``) ends exactly at
                  a page whose next page is unmapped, so no fault may be
                  reported for the bytes after them
pmpfault          instruction access faults from PMP: a locked entry that
                  denies M mode, NAPOT and TOR regions denied to S and U, and a
                  64-byte region that a 32-bit instruction straddles, each
                  handled and recovered, plus a page that is executable and not
                  cacheable in the PMA
override_first    3,000 passes in S mode over an identity-mapped 2 MiB, each
                  a direct call that runs once into one of seven shared
                  entries, chosen at random when the program is assembled.
                  The call is a BTB miss, so predecode redirects to the entry.
                  The entries run ``fence.i`` or ``sfence.vma`` before an
                  indirect jump or a return, so the backend refetches into an
                  L1I or ITLB miss, or branch on a random bit, so the backend
                  redirects on a misprediction. Every first block after these
                  redirects ends in an indirect jump to one of two handlers,
                  which alternate so that the history names the next target,
                  or in a return to a call site that runs once.
far_dispatch      4,000 indirect calls from one site through a table to two
                  handlers near the call and two at ``0x8080_0000``, 8 MiB
                  away, in the order 0, 2, 1, 3, so that each handler's two
                  branches name the next target
correct_long      256 blocks of 16 RVC instructions with a ``c.j`` at the tenth
                  to the next block, run twice. The first pass enters each
                  block after its ``c.j``, which fills the L1I, and the second
                  enters at the block start, so every block is a BTB miss that
                  predecode corrects in the first of its two D2 cycles
================  =============================================================

Results of the last run of ``make test-programs``:

=============  ============  ==========  ==========  ============
program        instructions  exceptions  privilege   satp changes
                                         changes
=============  ============  ==========  ==========  ============
callgraph      37,837        0           0           0
callgraph512   100,178       0           0           0
interp         69,121        0           0           0
recursion      40,100        0           0           0
rvc            19,667        12          0           0
vm_sv39        480           15          14          9
vm_sv48        466           13          14          9
pagecross      356           4           2           2
pmpfault       228           7           13          0
correct_long   4,128         0           0           0
=============  ============  ==========  ==========  ============
