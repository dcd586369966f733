Test programs and commit traces
===============================

The top-level testbench runs RISC-V programs through the IFU. Each program is
built with the bare-metal GNU toolchain for RV64GC and run once on QEMU's
``virt`` machine, whose per-instruction execution log is converted into a
commit trace. The backend model replays that trace, checks every delivered
instruction against it, and drives the IFU's CSR state inputs (privilege and
satp) from it.

We would have used Spike's commit log, but Spike is not served as a package
here, so QEMU (``qemu-system-riscv64``) is the reference simulator.

Every program starts from reset at ``0x8000_0000`` in M mode with interrupts
disabled, uses only RV64GC, and ends in M mode by a store to the ``virt`` test
device (the finisher at ``0x10_0000``). A program checks its own result and
writes the pass code (``0x5555``) only when it is correct, so a QEMU exit status
other than zero fails the build.

Outputs
-------

``make programs`` builds every program into ``build/programs/<name>/``:

=================  ==========================================================
file               contents
=================  ==========================================================
``<name>.elf``     linked program
``<name>.hex``     memory image for ``$readmemh``
``<name>.trace``   commit trace
``<name>.cfg``     PMP and PMA configuration for the CSR state inputs
``<name>.dis``     disassembly, for reading only
``<name>.log``     raw QEMU log, for debugging the converter only
=================  ==========================================================

The build needs ``riscv64-unknown-elf-gcc``, ``riscv64-unknown-elf-objdump``,
``qemu-system-riscv64`` and ``python3``. A missing tool stops the build with an
error. The build does not use ``HOME``, and every generated program comes from
a fixed seed, so two builds give identical files.

Memory image
------------

The image holds every loadable byte of the ELF, including the page tables of
the programs that use translation. Those tables are static data with the A and
D bits already set, so QEMU never writes them and the image stays exact for the
L2 TLB model.

* Words are 64 bits, written as 16 hex digits, one per line.
* A word is little-endian. The byte at the lower address is in bits 7:0.
* An ``@`` line gives the word index of the next word, in hex, relative to the
  base ``0x8000_0000``. Word index ``i`` holds physical bytes
  ``0x8000_0000 + 8*i`` to ``0x8000_0000 + 8*i + 7``.
* Gaps between sections are skipped with a new ``@`` line. Words that the
  image does not name read as zero.
* Every image lies below ``0x8040_0000`` (word index below ``0x8_0000``), so a
  memory of ``2**19`` words is enough.

Example::

    @00000000
    0295006300500293
    @00001000
    0000000000000000

A memory declared as ``logic [63:0] mem [0:(1<<19)-1]`` is loaded with
``$readmemh("callgraph.hex", mem)``.

Commit trace
------------

The trace is a text file with one record per line. Every line starts with a
one-letter record kind, followed by fields separated by single spaces. Numbers
are hex without a prefix, except the privilege, which is one decimal digit
(0 for U, 1 for S, 3 for M). A reader takes the kind with ``%s`` and then the
fields of that kind.

====  ===============================================  ==========================
kind  fields                                           meaning
====  ===============================================  ==========================
I     priv, pc (16 digits), bits (4 or 8 digits)       instruction retired
X     priv, pc, bits, cause (2 digits), tval (16       synchronous exception
      digits), handler (16 digits)
P     priv                                             privilege change
S     satp (16 digits)                                 satp change
====  ===============================================  ==========================

Records are in commit order:

* ``I`` gives the instruction bits as fetched. A compressed instruction has 4
  hex digits and a 32-bit one has 8, and bits 1:0 tell them apart as usual.
  The pc is virtual whenever translation is on.
* ``X`` is an instruction that did not retire because it raised an exception.
  The next record after it starts at the handler. For an instruction fetch
  fault (cause 1 or 12) nothing was fetched and bits is ``00000000``. For every
  other cause, bits are the instruction as fetched. A 32-bit instruction whose
  second half lies on a faulting page has the pc of its first half and the tval
  of the second page.
* ``P`` follows the record that changed the privilege (an ``mret`` or ``sret``
  ``I`` record, or an ``X`` record). Every record after it runs at the new
  privilege.
* ``S`` follows the ``I`` record of the CSR instruction that wrote satp, and
  every record after it uses the new value. satp is zero at reset.

The trace ends with the ``I`` record of the store to the finisher. Example
lines::

    I 3 0000000080000000 00500293
    I 3 0000000080000004 12fd
    I 3 000000008000003e 30200073
    P 1
    X 1 0000000000402ffe 00000000 0c 0000000000403000 0000000080000400
    P 3
    I 3 00000000800002a0 18051073
    S 8000000000080005

Fence instructions (``fence.i`` and ``sfence.vma``) appear as ordinary ``I``
records, and the backend model recognises them by their bits.

Configuration file
------------------

``<name>.cfg`` has one entry per line, a keyword followed by hex fields:

* ``pmp <index> <cfg> <addr>`` gives PMP entry ``index`` (0 to 15), its 8-bit
  configuration (R, W, X, A and L as in ``pmpcfg``) and its ``pmpaddr`` value
  (address bits 55:2). All 16 entries are listed, and unused ones are zero.
* ``pma <base> <size> <x> <c>`` gives a PMA region with a 4 KiB-aligned base, a
  size that is a multiple of 4 KiB, and the executable and cacheable bits.
  Regions do not overlap, there are at most 8, and an address in no region is
  neither executable nor cacheable.

The PMP entries are the values that the program itself writes before it first
leaves M mode, taken from QEMU's CSR write events. A program never rewrites PMP
after that, so the entries are constant for the whole trace. PMP regions are
64-byte aligned to match the IFU's granularity. Example::

    pmp 0 0f 0000000020000fff
    pmp 1 00 0000000000000000
    pma 0000000080000000 0000000008000000 1 1

Building and checking
---------------------

``make programs`` builds everything incrementally. ``make test-programs``
builds everything and checks every trace, printing one PASS or FAIL line per
program. A trace passes when:

* QEMU exited through the finisher with the pass code.
* The trace is not empty, starts at ``0x8000_0000`` in M mode, and ends with
  the finisher store in M mode.
* The bits of every ``I`` and ``X`` record equal the image bytes at its pc. A
  virtual pc is translated by walking the program's page tables in the image.
* The pc of every record follows from the one before it. A record that is not
  a jump, branch, ``mret``, ``sret`` or exception is followed by the next
  sequential pc.

``CALLGRAPH512_CALLS`` sets the number of calls of callgraph512 (the CI
default gives about 100,000 instructions), and a larger value gives the long
run for the prefetch target, for example
``make programs CALLGRAPH512_CALLS=20000``.

How a trace is made
-------------------

QEMU runs with one instruction per translation block and without block
chaining, and logs translated code, every executed block and every exception
(``-d in_asm,exec,nochain,int``). The programs that leave M mode also log the
CPU state before every instruction (``-d cpu``) and the PMP CSR write events.
The converter takes the instruction bits from the translation of each block,
the privilege from the block flags and from ``mstatus`` across ``mret`` and
``sret``, satp from the CPU state after each satp write, and the handler from
the first block executed after an exception. It drops the boot ROM code that
runs before ``0x8000_0000`` and everything after the finisher store.

Programs
--------

=============  ==============================================================
program        exercises
=============  ==============================================================
callgraph      about 180 KiB of generated functions called in a fixed
               pseudo-random order, so the hot code is several times the L1I
callgraph512   about 512 KiB of generated functions visited repeatedly, the
               program of the prefetch target
interp         bytecode interpreter with an indirect jump through a dispatch
               table, several opcodes
recursion      recursion to depths between 40 and 100, so the 32-entry return
               stack overflows and returns mispredict
rvc            every kind of compressed instruction, compressed branches and
               jumps, 32-bit instructions at odd halfword offsets and across
               32-byte and 64-byte boundaries
vm_sv39        Sv39 with 4 KiB, 2 MiB and 1 GiB pages, S and U mode, ASIDs and
               global pages, satp changes with ``sfence.vma``, and instruction
               page faults that the handler recovers from
vm_sv48        as vm_sv39 with Sv48, adding a 512 GiB page
pagecross      a 32-bit instruction across a page boundary into an unmapped
               page, and a block that returns just before an unmapped page
pmpfault       an instruction access fault from a PMP region denied to S and
               U mode, handled and recovered
=============  ==============================================================
