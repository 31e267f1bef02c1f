RAM mapping
===========

Every RAM of the block, apart from the pool's link array and free list (see
RAMs of the block), is an instance of the wrapper ``gz_ram_1r1w``, with one
read port and one write port on the block clock. The wrapper keeps an array of
up to 4,096 bits in flops. A larger array is built from the ASAP7 register-file
macros, which have a read port and a write port of their own, so one read and
one write can be done in every cycle without a scheme on top.

Wrapper behaviour
-----------------

The ports and their behaviour are the same whichever way an array is built.

======================  ==================================================
Rule                    Behaviour
======================  ==================================================
Read latency            ``read_data`` shows the word ``READ_LATENCY`` cycles
                        after ``read_enable`` (at least 1).
Idle read port          ``read_data`` is defined only in the cycle that a read
                        returns. In every other cycle it is undefined, and the
                        simulation models change it, so a caller that uses a
                        word after that cycle fails its tests.
Write                   The word is written at the clock edge, and a read in a
                        later cycle returns it.
Same-address collision  A read and a write of one address in one cycle
                        return undefined data. The simulation models return
                        the inverted old word, so a caller that depends on it
                        fails its tests.
======================  ==================================================

Macro tiling
------------

An array of ``DEPTH`` words of ``WIDTH`` bits is cut into banks of macro words
and columns of 64 bits. Arrays deeper than 64 words use ``fakeregfile_128x64``,
and shallower ones use ``fakeregfile_64x64``. The high address bits select the
bank, and only that bank is read or written. The last column is padded with
zeros. The write mask is tied high.

The write address and data can come in ``WRITE_COPIES`` equal copies, each
from its own register in the caller. Copy ``c`` drives the banks from
``c * BANKS / WRITE_COPIES`` up to the next copy's first bank, so no register
bit drives a macro in every bank. The last-value RAM uses one copy per 16
banks (4 at 8,192 symbols), and synthesis is told to keep the copies apart.
The flop branch takes copy 0.

The macro output has no enable, so the wrapper registers the bank of each read
and selects that bank's output for the first read stage. Later stages, when
``READ_LATENCY`` is over 1, are flops behind the select. The select tree
therefore sits between the macro output and the next register, which leaves
most of a cycle for it at two-cycle latency.

Nothing depends on what a macro drives after a cycle in which ``ren_in`` is
low, so any register file with a one-cycle read can take the place of these.

Arrays of 32 words or fewer stay in flops at any width, because the smallest
macro used has 64 words. The shipped builds have no such array over 4,096
bits, and synthesis refuses one over 4,608 bits. The formal harnesses use them
at reduced sizes (an 8-word montage egress FIFO, for example).

The one-port ``fakeram`` macros are not used. A one-read one-write RAM built
from them needs banking with a conflict buffer or a doubled clock, and the
register files are already denser than the one-port macros (about 0.034 um²
per bit against 0.042 um²).

RAMs of the block
-----------------

The counts are for 8,192 symbols.

=====================  ======  ==========  =======  =======  ===============
RAM                    Words   Bits        Latency  Count    Macros
=====================  ======  ==========  =======  =======  ===============
Quote table slice      8,192   176         2        16       3,072 of 128x64
Last value (nbbo)      8,192   122         2        1        128 of 128x64
Last value (montage)   8,192   760         2        1        768 of 128x64
Pool data              512     191         1        1        12 of 128x64
Egress FIFO (nbbo)     64      256         2        1        4 of 64x64
Egress FIFO (montage)  64      1,024       2        1        16 of 64x64
=====================  ======  ==========  =======  =======  ===============

The nbbo build places 3,212 macros of 128 words and 4 of 64 words. The montage
build places 3,852 and 16 in RTL, but its netlist has 2,828 of 128 words.
The montage build never reads the quote time, so synthesis removes the third
column of every quote table slice (1,024 macros), which holds only quote-time
bits.

The pool link array and free list (512 words of 9 bits each) are kept in
flops outside the wrapper. A refill follows the link word of the entry it
reads in the same cycle, which no wrapper read latency allows, and every
free-list entry is set at reset. Synthesis accepts flop arrays up to 4,608
bits for them.

Simulation models
-----------------

``rtl/macros`` contains a simulation model of each macro that the wrapper uses,
named as the macro and with its pins, and the two models share one body.
Simulation and synthesis read the same wrapper. In synthesis the macro's
Liberty cell takes the place of the model.

The models and the flop branch of the wrapper corrupt the two undefined cases.
A same-address read and write returns the inverted old word. In a cycle without
a read, the read output is shifted left by one bit and its inverted top bit is
fed back into bit 0. A 64-bit word then takes 128 idle cycles to come back, and
a word of zeros changes too, so a caller that keeps using a word after its read
returned sees a different one. The values stay 0 or 1, which keeps the random
two-state start of the tests intact. The flop branch shifts in simulation
only, and synthesis (which defines ``SYNTHESIS``) builds a plain read enable
there.

The unit test ``unit_ram`` runs the quote table slice, the pool data and the
montage egress FIFO shapes above, a 200-word array of 70 bits at three-cycle
latency, three arrays that stay in flops (16 and 64 words of 64 bits, 8 words
of 1,024 bits) and a 1,024-word array of 130 bits with four write copies. It
drives random reads, writes, collisions and idle cycles, compares every read
in the cycle it returns, and checks that a cycle without a returning read
never repeats the last word returned.
