Test programs and commit traces
===============================

The top-level testbench runs RISC-V programs through the IFU. Each program is
built with the bare-metal GNU toolchain for RV64GC and run once on QEMU's
``virt`` machine, whose per-instruction execution log is converted into a
commit trace. The backend model replays that trace, checks every delivered
instruction against it and drives the privilege and ``satp`` inputs from it.
The PMP and PMA inputs come from a configuration file written with the trace.
The statement of work names Spike's commit log, but Spike is not served as a
package here, so we use QEMU (``qemu-system-riscv64`` from the Debian package
``qemu-system-misc``).

Every program starts from reset at ``0x8000_0000`` in M mode with interrupts
disabled and ends in M mode with a store to the ``virt`` test finisher at
``0x10_0000``. A program checks its own results and writes the pass code only
when they are correct, and any unexpected trap writes a fail code. QEMU then
exits with a non-zero status and the build stops.

Programs
--------

The main program lies from ``0x8000_0000``, page tables from
``0x8018_0000``, 4 KiB code pages from ``0x8019_0000``, the 2 MiB page from
``0x8020_0000`` and code out of the main BTB's reach from ``0x8080_0000``. The
call-graph programs come from a generator with a fixed seed, so two builds
give identical images and traces.

==================  ===========================================================
program             exercises
==================  ===========================================================
callgraph           176 KiB of generated functions (180 functions and 16
                    leaves) called directly in a fixed pseudo-random order;
                    taken jumps skip cold code
callgraph512        529 KiB of generated functions (512 and 16 leaves) called
                    indirectly through a table, 1,024 calls
                    (``CALLGRAPH512_CALLS``)
callgraph512_long   callgraph512 with 2,048 calls, so every function runs once
                    cold and three times hot, the program of target 3
interp              three bytecode programs over 16 opcodes, run by a threaded
                    interpreter with one indirect jump per handler and by a
                    ``switch`` compiled to a jump table
recursion           non-tail recursion to depths of 33 to 100, mutual recursion
                    to depth 90 and tree recursion, so the 32-entry RAS
                    overflows
rvc                 every RV64C instruction kind, ``c.ebreak`` with a handler,
                    32-bit instructions at odd halfwords and across 32-byte
                    and 64-byte boundaries, a jump to the last halfword of a
                    line, and compiled C
vm_sv39             Sv39 with 4 KiB, 2 MiB and 1 GiB pages and a top-half
                    alias, S and U mode, global pages, ASIDs 1 and 2,
                    ``sfence.vma`` by ASID and by address, and recovered page
                    faults (unmapped, no X, U page from S, S page from U,
                    non-canonical), all twice
vm_sv48             as vm_sv39 in Sv48, where the non-canonical Sv39 address is
                    a 512 GiB page that executes
pagecross           a 32-bit instruction across a page into an unmapped page
                    (then mapped and retried), one into a page without X, and
                    functions ending exactly at a page whose next page is
                    unmapped
pmpfault            PMP access faults (a locked entry denying M, NAPOT and TOR
                    regions denied to S and U, a 64-byte region that a 32-bit
                    instruction straddles), and an executable page that is not
                    cacheable
ittage_itlb         2,000 passes of a dispatch loop in S mode, each an
                    ``sfence.vma`` and an indirect call to one of four handler
                    pages, so every ITTAGE target misses in the ITLB
ras_wrongpath       400 rounds of recursion to a random depth of 1 to 16, whose
                    mispredicted base case sends the wrong path past the 32
                    return stack nodes
override_first      3,000 passes in S mode over an identity-mapped 2 MiB page,
                    each a direct call into one of seven entries that run
                    ``fence.i``, ``sfence.vma`` or a random branch, so that the
                    first block after each redirect ends in an indirect jump
                    or a return
far_dispatch        4,000 indirect calls from one site to two handlers near it
                    and two at ``0x8080_0000``, 8 MiB away, in the order 0, 2,
                    1, 3
fence_window        150 rounds, each rewriting two regions of 128 words (a new
                    ``addi`` immediate per generation and a jump to one of 16
                    pads) and running each after its ``fence.i``
correct_long        256 blocks of 16 RVC instructions with a ``c.j`` at the
                    tenth to the next block, run twice: the first pass enters
                    each block after its ``c.j`` and fills the L1I, the second
                    enters at the start, so predecode corrects every block in
                    the first of its two D2 cycles
move_chain          256 lines of one ``jal`` each, line i jumping to line
                    i + 3 (mod 256), run eight times, so every line takes its
                    own L1I set and the fall-through prefetches of the first
                    pass bring two unused lines for each used one
p2_first_line       600 indirect jumps to 32 targets picked by a xorshift
                    generator. Each target starts past the middle of its
                    line and exits there with a ``jal``, a taken ``beq`` or a
                    ``c.j``, and six evictors in the next line's set run after
                    it, so that line is out of the L1I at the next visit.
                    The evictors' jumps keep the targets out of the micro
                    BTB, while the main BTB holds them, so P2 moves each
                    target's exit into its first line
p2_last_halfword    p2_first_line with every target a ``c.j`` in the last
                    halfword of its line
short_fault_lane    100 trap returns to ``0x8000_1ff6``, whose four compressed
                    instructions end at a 32-bit instruction reaching into
                    page ``0x8000_2000``, which its PMA region makes not
                    executable. QEMU has no PMA, so a locked PMP entry
                    without execute stands in for the region there. The
                    program stays in M mode, so its PMP writes are not logged
                    and the IFU sees the PMA region alone
==================  ===========================================================

The program sources are in ``dv/tests/cases/``, and the call graphs are
generated by ``dv/programs/gen_callgraph.py``. Only fence_window modifies its
own code, and only before a ``fence.i``, so the image holds the fetched bits
of every pc until the first ``fence.i``. From then on the trace check lets a
pc take new bits once after each ``fence.i`` and takes them into its image,
and the testbench does the same when it sends the ``fence.i`` (see the
verification note).

Outputs
-------

``make programs`` builds every program into ``build/programs/<name>/``, and
``make programs-<name>`` builds one. The build needs
``riscv64-unknown-elf-gcc`` and ``-objdump`` (Debian packages
``gcc-riscv64-unknown-elf`` and ``binutils-riscv64-unknown-elf``),
``qemu-system-riscv64`` and ``python3``, and a missing tool stops it with an
error. It does not use ``HOME``.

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

Memory image
------------

The image holds every loadable byte of the ELF, page tables included. The
tables are static data with A and D already set, so QEMU never writes them
and the image stays exact for the L2 TLB model.

* Words are 64 bits, 16 hex digits a line, little-endian (the byte at the
  lower address in bits 7:0).
* An ``@`` line gives the word index of the next word in hex, relative to
  ``0x8000_0000``, so word ``i`` holds bytes ``0x8000_0000 + 8*i`` to
  ``0x8000_0000 + 8*i + 7``.
* Gaps are skipped with a new ``@`` line, and words the image does not name
  read as zero.
* Every image lies below ``0x8100_0000``. Only far_dispatch uses more than
  the first 4 MiB, so the testbench keeps the image in a sparse memory.

Example::

    @00000000
    2e01011300004117
    @00030000
    0000000020061001

Commit trace
------------

The trace has one record per line: a one-letter kind, then fields separated
by single spaces. Numbers are hex without a prefix, except the privilege,
which is one decimal digit (0 for U, 1 for S, 3 for M). A reader takes the
kind with ``%s`` and then its fields, for example
``$fscanf(fd, "%d %h %h", priv, pc, bits)`` after an ``I``.

====  ===========================================  ============================
kind  fields                                       meaning
====  ===========================================  ============================
I     priv, pc, bits                               instruction retired
X     priv, pc, bits, cause, tval, handler         synchronous exception
P     priv                                         privilege change
S     satp                                         satp change
====  ===========================================  ============================

The pc, tval, handler and satp fields have 16 digits and cause has 2. The bits
field has 4 digits for a compressed instruction and 8 for a 32-bit one.
Records are in commit order:

* ``I`` gives the instruction bits as fetched, at a virtual pc whenever
  translation is on.
* ``X`` is an instruction that raised an exception and did not retire, and
  the next record is at the handler. For a fetch fault (cause 1 or 12) bits
  is ``00000000``, and for every other cause bits hold the instruction. A
  32-bit instruction whose upper half faults has the pc of its first byte and
  the tval of its upper half.
* ``P`` follows the record that changed the privilege (an ``X``, or the ``I``
  of an ``mret`` or ``sret``).
* ``S`` follows the ``I`` of the CSR instruction that wrote ``satp``, which is
  zero at reset.

The trace ends with the ``I`` of the finisher store. ``fence.i`` and
``sfence.vma`` are ordinary ``I`` records that the backend model recognises by
their bits. Example lines from vm_sv39 and pagecross::

    I 3 0000000080000000 00004117
    S 8000100000080180
    I 3 00000000800000b8 30200073
    P 1
    I 1 0000000000400ffc 0001
    X 1 0000000000400ffe 00000000 0c 0000000000401000 00000000800000d0
    X 1 0000000080000208 00000073 09 0000000000000000 00000000800000b8
    P 3

Configuration file
------------------

``<name>.cfg`` has one entry per line:

* ``pmp <index> <cfg> <addr>``: PMP entry ``index`` (decimal, 0 to 15), its
  8-bit configuration in hex as in ``pmpcfg``, and its ``pmpaddr`` in hex.
  All 16 entries are listed, and unused ones are zero.
* ``pma <base> <size> <x> <c>``: a PMA region with a 4 KiB-aligned base and a
  size in hex, and the executable and cacheable bits. There are 1 to 8
  regions and they do not overlap. By default RAM (``0x8000_0000``, 128 MiB)
  is executable and cacheable.

The PMP entries are the values that the program writes before it first leaves
M mode, taken from QEMU's CSR write events, and the converter fails if a
program writes PMP later. The testbench drives them from reset, which gives
the same fetch results because no program fetches from a region whose PMP
result changes before its last write. Every PMP region is 64-byte aligned, to
match the IFU's granularity. Example from pmpfault::

    pmp 0 99 00000000200641ff
    pmp 5 1f 003fffffffffffff
    pma 0000000080000000 0000000000196000 1 1
    pma 0000000080196000 0000000000001000 1 0

Converter
---------

QEMU runs with one instruction per translation block and no chaining, and
logs translated code, executed blocks and exceptions
(``-d in_asm,exec,nochain,int``). The programs that leave M mode also log the
CPU state before every instruction and the PMP CSR writes.

* Instruction bits come from the translation of each block, found by its host
  address, because QEMU shares one block between virtual aliases of a page.
* The privilege comes from bits 23:22 of the block flags in QEMU 10, and after
  ``mret`` or ``sret`` also from ``mstatus``, and the two must agree. A QEMU
  that moves the field fails the conversion.
* An exception at the pc of the block just executed did not retire, and one
  at another pc is a fetch fault whose handler is the next block.
* ``satp`` comes from the CPU state after each ``satp`` write.
* The boot ROM code and the instructions after the finisher store are
  dropped.

Checking
--------

``make test-programs`` builds everything, checks every trace and prints one
``PASS`` or ``FAIL`` line per program. The checker
(``dv/programs/check_trace.py``) is written from the privileged specification
apart from the converter. A trace passes when:

* it is not empty, starts at ``0x8000_0000`` in M mode and ends with the
  finisher store in M mode;
* the bits of every ``I`` and ``X`` record equal the image at its pc, with a
  virtual pc translated through the page tables in the image and every fetch
  checked against the PMP and PMA of the ``.cfg`` file;
* every fetch fault is one that this walk and these checks give, with the
  same cause and tval;
* every pc follows from the record before it;
* privilege and ``satp`` change only where the format allows.

``make test-programs`` passes every program:

=================  ============  ==========  ==========  ============
program            instructions  exceptions  privilege   satp changes
                                             changes
=================  ============  ==========  ==========  ============
callgraph          37,837        0           0           0
callgraph512       100,178       0           0           0
callgraph512_long  200,431       0           0           0
interp             69,121        0           0           0
recursion          40,100        0           0           0
rvc                19,667        12          0           0
vm_sv39            480           15          14          9
vm_sv48            466           13          14          9
pagecross          356           4           2           2
pmpfault           228           7           13          0
ittage_itlb        34,052        1           2           1
ras_wrongpath      39,016        0           0           0
override_first     16,141        1           2           1
far_dispatch       52,031        0           0           0
fence_window       127,826       0           0           0
correct_long       4,128         0           0           0
move_chain         2,090         0           0           0
p2_first_line      15,350        0           0           0
p2_last_halfword   13,230        0           0           0
short_fault_lane   2,241         100         0           0
=================  ============  ==========  ==========  ============
