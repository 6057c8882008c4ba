The registers are 32 bits wide and sit at 32-bit aligned byte offsets on the
AXI4-Lite port. Every register, field and reset value is listed below. The C
header ``sw/hg_regs.h`` gives the same offsets and fields.

Bus behaviour
~~~~~~~~~~~~~

The AXI4-Lite slave takes one write and one read at a time. The write address
and write data may arrive in either order, and each is accepted as soon as the
slave holds no earlier address or data of its own channel. A write is performed
in the first cycle in which both its address and data have been accepted and
the previous write response has been taken. A read is performed in the cycle
after its address has been accepted, except for the counter data registers,
which wait for a counter snapshot in progress. The next read address is
accepted after the read data has been taken.

Offsets 0x0A00 to 0x0AFF (schedule registers) and 0x0B00 to 0x0BFF
(synchronization registers) are served by their own register blocks. An
access to one of these regions is performed when its block answers, that is
for a write in the cycle before ``BVALID`` is asserted and for a read in the
cycle before ``RVALID`` is asserted, at least three cycles
later than an access elsewhere, and it completes with that block's response.
The cycle in which the schedule block takes an access is given under Cycle
timing. Accesses to the two regions are performed one at a time.
When a read and a write to them are both waiting, the write goes first unless
the last access performed in the two regions was a write. An access to another
offset is never delayed by them, so the read and write channels stay
independent.

Every ready output is low while the core is in reset and until initialization
has finished (``READY`` in ``STATUS``). ``awprot`` and ``arprot`` are ignored,
and so are the two low address bits.

.. list-table:: Responses
   :header-rows: 1
   :widths: 40 15 45

   * - Access
     - Response
     - Effect
   * - Read or write of a mapped register
     - OKAY
     - As specified for the register.
   * - Read of an unmapped offset
     - SLVERR
     - Data is zero.
   * - Write to an unmapped offset or to a read-only register
     - SLVERR
     - None.
   * - Write refused by the bank lock, or a table command while busy
     - SLVERR
     - None (see below).
   * - Access to 0x0A00 to 0x0BFF
     - From the block
     - As specified for the schedule and synchronization registers.
   * - Read of a write-only register
     - OKAY
     - Data is zero.

Byte strobes are honoured on read-write registers. On write-one-to-clear,
write-one-to-set and command registers an unstrobed byte counts as zero. A
command register starts its command on any write with ``wstrb[0]`` set.

The read and write channels are independent. A read and a write of the same
register performed in the same cycle return the value held before the write.
A read whose address is sent after the write response has been received always
returns the written value. Reads never clear or change a register, except that
reading the low word of a 64-bit register latches its high word. The counter
registers ``CNT_*`` have no such latch, because both words come from the copy
taken by the last ``CNT_SELECT`` write.

.. list-table:: Access types
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Meaning
   * - RW
     - Read and write.
   * - RO
     - Read only.
   * - W1C
     - Read. Writing 1 to a bit clears it, writing 0 has no effect.
   * - W1S
     - Read. Writing 1 to a bit sets it, writing 0 has no effect. Hardware
       clears it.
   * - WO
     - Write only. Reads return zero.
   * - CMD
     - Read and write. A write starts a command with the written value.
   * - WC
     - Read. Any write clears the register as described for it, whatever its
       data and strobes.

Register map
~~~~~~~~~~~~

Port registers are repeated for port ``p`` = 0 to 8 (8 is the host port). Rate
registers are repeated for bank ``b`` = 0, 1, sharing registers for class
``c`` = 0 to 8 and ECC logs for RAM ``r`` = 0 to 3. Offsets are in hexadecimal.

.. list-table::
   :header-rows: 1
   :widths: 22 20 8 14 36

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x0000
     - ``ID``
     - RO
     - 0x4847_5445
     - Block identifier.
   * - 0x0004
     - ``STATUS``
     - RO
     - see fields
     - Ready, sync and busy flags.
   * - 0x0008
     - ``CONTROL``
     - RW
     - 0x0
     - Synchronization enable, active bank, schedule started.
   * - 0x000C
     - ``FREE_CELLS_MIN``
     - WC
     - 0x0000_2000
     - [13:0] lowest ``FREE_CELLS`` since reset or the last write.
   * - 0x0010
     - ``IRQ_STATUS``
     - W1C
     - 0x0
     - Interrupt status.
   * - 0x0014
     - ``IRQ_ENABLE``
     - RW
     - 0x0
     - Interrupt enable, same bits as ``IRQ_STATUS``.
   * - 0x0018
     - ``FREE_CELLS``
     - RO
     - none
     - [13:0] free cells in the buffer.
   * - 0x001C
     - ``LOST_CELLS``
     - RO
     - 0x0
     - [13:0] cells lost to cell link and queue link errors since reset.
   * - 0x0020
     - ``CYCLE_LEN``
     - RW
     - 0x000F_4240
     - [29:0] cluster cycle length in ns (1,000,000).
   * - 0x0024
     - ``INCREMENT_FRAC``
     - RW
     - 0xBD37_A6F5
     - Fractional ns of the time increment, staged.
   * - 0x0028
     - ``INCREMENT_NS``
     - RW
     - 0x0000_0001
     - Whole ns of the time increment. A write applies both words.
   * - 0x0030
     - ``TIME_SET_LO``
     - RW
     - 0x0
     - Bits 31:0 of the time to set, in ns.
   * - 0x0034
     - ``TIME_SET_HI``
     - RW
     - 0x0
     - Bits 63:32 of the time to set. A write sets the time.
   * - 0x0040
     - ``TIME_NS_LO``
     - RO
     - none
     - Synchronized time bits 31:0 in ns. Reading latches 0x0044 to 0x0058.
   * - 0x0044
     - ``TIME_NS_HI``
     - RO
     - 0x0
     - Latched synchronized time bits 63:32.
   * - 0x0048
     - ``TIME_FRAC``
     - RO
     - 0x0
     - Latched fractional ns.
   * - 0x004C
     - ``TIME_CYCLE_NUM``
     - RO
     - 0x0
     - Latched cluster cycle number.
   * - 0x0050
     - ``TIME_CYCLE_NS``
     - RO
     - 0x0
     - [29:0] latched ns within the cluster cycle.
   * - 0x0054
     - ``TIME_CONT_LO``
     - RO
     - 0x0
     - Latched continuous time bits 31:0.
   * - 0x0058
     - ``TIME_CONT_HI``
     - RO
     - 0x0
     - Latched continuous time bits 63:32.
   * - 0x0060
     - ``ECC_INJECT``
     - W1S, RW
     - 0x0
     - Error injection arm bits and double-bit select.
   * - 0x0064
     - ``ECC_CLEAR``
     - WO
     - 0x0
     - [3:0] writing 1 clears the log of RAM ``r``.
   * - 0x0100 + 0x10 p
     - ``DEFAULT_VID``
     - RW
     - 0x0000_0001
     - [11:0] VID of untagged and priority-tagged frames on port ``p``.
   * - 0x0104 + 0x10 p
     - ``DRR_QUANTUM``
     - RW
     - 0x05EE_05EE
     - [15:0] BE0 quantum, [31:16] BE1 quantum in bytes (1,518 each).
   * - 0x0108 + 0x10 p
     - ``ARRIVAL_LO``
     - RO
     - 0x0
     - Arrival time bits 31:0 of the last ingress event of port ``p``.
       Reading latches the high word.
   * - 0x010C + 0x10 p
     - ``ARRIVAL_HI``
     - RO
     - 0x0
     - Latched arrival time bits 63:32.
   * - 0x0200 + 0x100 b + 0x8 p
     - ``BE_RATE``
     - RW
     - 0x0
     - [23:0] refill in 1/65,536 byte per core cycle, [31] enable.
   * - 0x0204 + 0x100 b + 0x8 p
     - ``BE_BURST``
     - RW
     - 0x0000_4000
     - [23:0] bucket size in bytes (16,384).
   * - 0x0400 + 0x40 p + 0x4 c
     - ``SHARE``
     - RW
     - 0x0200_0004
     - [13:0] reserved cells (4), [29:16] shared threshold in cells (512).
   * - 0x0700 + 0x20 r
     - ``ECC_CORR_COUNT``
     - RO
     - 0x0
     - Correctable errors in RAM ``r``, saturating.
   * - 0x0704 + 0x20 r
     - ``ECC_UNCORR_COUNT``
     - RO
     - 0x0
     - Uncorrectable errors in RAM ``r``, saturating.
   * - 0x0708 + 0x20 r
     - ``ECC_FIRST``
     - RO
     - 0x0
     - First error since reset or clear.
   * - 0x070C + 0x20 r
     - ``ECC_LAST``
     - RO
     - 0x0
     - Most recent error.
   * - 0x0800
     - ``TBL_COMMAND``
     - CMD
     - 0x0
     - Table command and bank.
   * - 0x0804
     - ``TBL_STATUS``
     - RO
     - 0x0
     - Busy, status code and result stream.
   * - 0x0808
     - ``TBL_MAC_LO``
     - RW
     - 0x0
     - Key MAC address bytes 0 to 3, byte n in bits 8n+7:8n.
   * - 0x080C
     - ``TBL_MAC_HI``
     - RW
     - 0x0
     - [15:0] key MAC address bytes 4 and 5.
   * - 0x0810
     - ``TBL_VID``
     - RW
     - 0x0
     - [11:0] key VID.
   * - 0x0814
     - ``TBL_STREAM``
     - RW
     - 0x0
     - [11:0] stream argument.
   * - 0x0820
     - ``TBL_REC_CTRL``
     - RW
     - 0x0
     - Record argument: valid, class, PCP, port mask.
   * - 0x0824
     - ``TBL_REC_MAX_LEN``
     - RW
     - 0x0
     - [13:0] record argument ``max_len``.
   * - 0x0828
     - ``TBL_REC_WINDOW_OPEN``
     - RW
     - 0x0
     - [29:0] record argument ``window_open``.
   * - 0x082C
     - ``TBL_REC_WINDOW_CLOSE``
     - RW
     - 0x0
     - [29:0] record argument ``window_close``.
   * - 0x0830
     - ``TBL_REC_RC_INTERVAL``
     - RW
     - 0x0
     - Record argument ``rc_interval``.
   * - 0x0834
     - ``TBL_REC_RC_JITTER``
     - RW
     - 0x0
     - Record argument ``rc_jitter``.
   * - 0x0840 to 0x0854
     - ``TBL_RES_*``
     - RO
     - 0x0
     - Record read back by ``STREAM_READ``, same layout as 0x0820 to 0x0834.
   * - 0x0900
     - ``CNT_SELECT``
     - CMD
     - 0x0
     - Counter block and row. A write takes a snapshot of the row.
   * - 0x0904
     - ``CNT_STATUS``
     - RO
     - 0x0
     - [0] snapshot in progress.
   * - 0x0910
     - ``CNT_FRAMES_LO``
     - RO
     - 0x0
     - Snapshot frames bits 31:0.
   * - 0x0914
     - ``CNT_FRAMES_HI``
     - RO
     - 0x0
     - Snapshot frames bits 63:32.
   * - 0x0918
     - ``CNT_BYTES_LO``
     - RO
     - 0x0
     - Snapshot bytes bits 31:0.
   * - 0x091C
     - ``CNT_BYTES_HI``
     - RO
     - 0x0
     - Snapshot bytes bits 63:32.
   * - 0x0920
     - ``CNT_DROPS_LO``
     - RO
     - 0x0
     - Snapshot dropped frames bits 31:0 (stream rows only).
   * - 0x0924
     - ``CNT_DROPS_HI``
     - RO
     - 0x0
     - Snapshot dropped frames bits 63:32 (stream rows only).
   * - 0x0A00 to 0x0AFF
     - Schedule
     -
     -
     - Validation, commits and dispatch tables (Schedule registers).
   * - 0x0B00 to 0x0BFF
     - Synchronization
     -
     -
     - Sync masters and servo (Synchronization registers).

Offsets not listed are unmapped. Bits not listed in a field table read as
zero and ignore writes.

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table:: ``STATUS``
   :header-rows: 1
   :widths: 12 24 64

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``READY``
     - Initialization has finished. It always reads 1, because the bus is
       held off until then.
   * - 1
     - ``SYNCED``
     - The time base counts as synchronized.
   * - 2
     - ``CYCLE_VALID``
     - The cluster cycle number and ns within the cycle are valid.
   * - 3
     - ``TBL_BUSY``
     - A table command is in progress (copy of ``TBL_STATUS.BUSY``).
   * - 4
     - ``CNT_BUSY``
     - A counter snapshot is in progress (copy of ``CNT_STATUS.BUSY``).

.. list-table:: ``CONTROL``
   :header-rows: 1
   :widths: 12 24 64

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``SYNC_ENABLE``
     - Enables clock synchronization. While 0 the time base runs free.
   * - 1
     - ``ACTIVE_BANK``
     - Active bank of the stream table, the BE rates and the dispatch tables.
   * - 2
     - ``SCHEDULE_STARTED``
     - The schedule is started.

``SYNC_ENABLE`` is held in this register. ``ACTIVE_BANK`` and
``SCHEDULE_STARTED`` belong to the reconfiguration controller. A write of
``CONTROL`` with ``wstrb[0]`` set passes bits 1 and 2 to the controller as a
request, which it takes or refuses as specified under Starting and stopping,
and the write completes with OKAY either way. Reads return the controller's
state, which includes the effect of a write from the cycle after the write is
performed.

Configuration banks
~~~~~~~~~~~~~~~~~~~

The stream table and the BE rate registers each have two banks. The
reconfiguration controller decides which banks can be written, as specified
under Write locks and validated state. While the schedule is stopped both
banks can be written. A write of ``BE_RATE`` or ``BE_BURST`` in a bank that
cannot be written completes with SLVERR, changes nothing and sets
``IRQ_STATUS.WRITE_REFUSED``. A ``STREAM_WRITE`` to such a bank completes with
status ``LOCKED``, sends nothing to the table and sets ``WRITE_REFUSED`` as
well. Reads of either bank are always allowed. Every write of ``BE_RATE`` or
``BE_BURST`` that is performed counts as a write to its bank for the validated
state, and so does every ``STREAM_WRITE`` that is not refused, once when it
starts and again when it completes.

Time
~~~~

Reading ``TIME_NS_LO`` returns bits 31:0 of synchronized time and latches, from
the same core cycle, its high word, its fraction, the cluster cycle number, the
ns within the cycle and continuous time into 0x0044 to 0x0058. Those registers
keep their values until the next read of ``TIME_NS_LO``, so software reads the
low word first.

``TIME_SET_HI`` and ``TIME_SET_LO`` hold a time in ns. A write of
``TIME_SET_HI`` sets the time whatever its strobes. Synchronized time becomes
``{TIME_SET_HI, TIME_SET_LO}`` as written, with a zero fraction, so software
writes the low word first. The request reaches the time base in the cycle after
the write is performed, and the time base applies it as specified in the Time
section.

A write to ``INCREMENT_FRAC`` is staged. A write to ``INCREMENT_NS`` applies
``{INCREMENT_NS, INCREMENT_FRAC}`` as the new increment, all 64 bits at once.
``INCREMENT_FRAC`` reads back the staged word. With synchronization enabled
the servo adjusts the rate around this increment.

For a write of ``INCREMENT_NS`` performed in cycle w (the cycle before
``BVALID`` is asserted), the time that the time base holds in cycle w + 8 is
the time of cycle w + 7 plus the new increment. Every earlier cycle adds the
old increment, and every later one the new increment. A read of
``TIME_NS_LO`` performed in cycle r returns the time of cycle r, so two reads
performed in cycle w + 7 or later differ by exactly the new increment times
the number of core cycles between them.

Indirect table access
~~~~~~~~~~~~~~~~~~~~~

The key table and both stream table banks are reached through the argument
registers and ``TBL_COMMAND``. Software writes the arguments that the command
needs, then ``TBL_COMMAND``, then polls ``TBL_STATUS`` until ``BUSY`` is 0 or
waits for ``IRQ_STATUS.TBL_DONE``. The arguments are copied when the command
starts, so they can be rewritten while it is busy.

.. list-table:: ``TBL_COMMAND``
   :header-rows: 1
   :widths: 12 24 64

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``OP``
     - Command (below). Codes 5 to 7 are refused with SLVERR.
   * - 8
     - ``BANK``
     - Stream table bank for ``STREAM_WRITE`` and ``STREAM_READ``.

.. list-table:: ``TBL_STATUS``
   :header-rows: 1
   :widths: 12 24 64

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``BUSY``
     - A command is in progress.
   * - 6:4
     - ``CODE``
     - Status of the last completed command.
   * - 27:16
     - ``STREAM``
     - Stream returned by the last completed command (the stream argument
       for ``LOCKED``).

.. list-table:: Table commands
   :header-rows: 1
   :widths: 8 20 24 48

   * - OP
     - Command
     - Arguments
     - Result
   * - 0
     - ``INSERT``
     - MAC, VID, stream
     - ``OK``, ``EXISTS`` (key present, nothing changed) or ``FULL`` (no
       eviction path found, nothing changed).
   * - 1
     - ``DELETE``
     - MAC, VID
     - ``OK`` or ``NOT_FOUND``.
   * - 2
     - ``LOOKUP``
     - MAC, VID
     - ``OK`` with the stream in ``TBL_STATUS.STREAM``, or ``NOT_FOUND``.
   * - 3
     - ``STREAM_WRITE``
     - bank, stream, record
     - ``OK``, or ``LOCKED`` for a bank that cannot be written.
   * - 4
     - ``STREAM_READ``
     - bank, stream
     - ``OK`` with the record in ``TBL_RES_*``.

.. list-table:: Status codes
   :header-rows: 1
   :widths: 12 88

   * - Code
     - Name
   * - 0
     - ``OK``
   * - 1
     - ``FULL``
   * - 2
     - ``EXISTS``
   * - 3
     - ``NOT_FOUND``
   * - 4
     - ``LOCKED``

.. list-table:: ``TBL_REC_CTRL`` and ``TBL_RES_CTRL``
   :header-rows: 1
   :widths: 12 24 64

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``VALID``
     - The stream exists in the bank.
   * - 7:4
     - ``CLASS``
     - Traffic class code.
   * - 10:8
     - ``PCP``
     - PCP written on egress.
   * - 11
     - ``PCP_REWRITE``
     - Rewrite the outer tag's PCP.
   * - 24:16
     - ``PORT_MASK``
     - Destination ports, bit 24 for the host port.

The MAC address 01:80:C2:00:00:0E, for example, is written as
``TBL_MAC_LO`` = 0x00C2_8001 and ``TBL_MAC_HI`` = 0x0000_0E00.

A write to ``TBL_COMMAND`` while ``BUSY`` is 1 completes with SLVERR and is
ignored. ``TBL_RES_*`` change only when a ``STREAM_READ`` completes with
``OK``. ``TBL_STATUS.STREAM`` is updated by every completed command.

Frames keep being looked up while a command runs. A key present before an
``INSERT`` starts and not deleted is found by every lookup, even while the
insertion moves it. A newly inserted key is found by every frame whose lookup
starts after the command has completed, and may or may not be found by a frame
looked up while it runs. The same holds for a deleted key, which is no longer
found once ``DELETE`` has completed. A frame looked up in the cycle of a
``STREAM_WRITE`` sees either the old or the new record of that stream, whole.
The bank lock is checked when a command starts, so a ``STREAM_WRITE`` started
while its bank could be written completes normally.

Statistics counters
~~~~~~~~~~~~~~~~~~~

Counters are 64 bits, count from zero after a core reset and wrap. Reads never
clear them. They are held in three blocks, each row with a frame count and a
byte count, and the stream block with a dropped-frame count as well.

.. list-table:: Counter blocks
   :header-rows: 1
   :widths: 10 14 26 50

   * - Block
     - Name
     - Row
     - Counted
   * - 0
     - Ingress
     - 16 p + reason (0 to 143)
     - One frame and its stored length for every ingress event of port ``p``
       under its admission reason. ``RX_DROPPED`` counts frames with zero
       bytes.
   * - 1
     - Egress
     - 16 p + kind (0 to 143)
     - One frame and its length for every egress event of port ``p`` under
       its kind, from the egress port and, for MAC ports, from the
       dispatcher. ``QUEUE_DISCARD`` counts every discarded frame with zero
       bytes. Rows of kinds 11 to 15 stay zero.
   * - 2
     - Stream
     - stream (0 to ``STREAMS`` - 1)
     - An accepted frame adds one frame and its stored length. A dropped
       frame adds one to the dropped count.

.. list-table:: ``CNT_SELECT``
   :header-rows: 1
   :widths: 12 24 64

   * - Bits
     - Field
     - Meaning
   * - 11:0
     - ``ROW``
     - Row within the block.
   * - 17:16
     - ``BLOCK``
     - Counter block (0 to 2).

A counter is read in two steps. Software writes ``CNT_SELECT``, and the row is
copied into ``CNT_FRAMES_*``, ``CNT_BYTES_*`` and ``CNT_DROPS_*`` a few cycles
later. Reads of those six registers wait until the copy is complete, so they
may follow the write response at once. The copy is atomic: it holds every
event that entered the update pipeline before it, and none after it. An event
that is still waiting in an input FIFO is counted later. The copy is taken
between two updates and is never delayed by events. A write of
``CNT_SELECT`` with a row or block out of range completes with SLVERR and
changes nothing. A write while a copy is in progress waits for the copy to
finish. ``CNT_DROPS_*`` read zero for ingress and egress rows. A high word
read after a new ``CNT_SELECT`` write belongs to the new copy, whichever low
word was read before it.

Every block accepts one update per core cycle. The event sources are held back
by their ready signals, never dropped, when more arrive than the block can
take. The ``ARRIVAL_LO`` and ``ARRIVAL_HI`` registers of a port take the arrival
time of every ingress event of that port, forwarded or dropped, when the event
enters the ingress update pipeline. Reading ``ARRIVAL_LO`` of any port latches
that port's high word in a single latch shared by all ports, so software reads
``ARRIVAL_LO`` and then ``ARRIVAL_HI`` of the same port.

ECC logs and error injection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each SECDED-protected RAM has its own log.

.. list-table:: ECC RAMs
   :header-rows: 1
   :widths: 10 30 60

   * - r
     - RAM
     - Address in the log
   * - 0
     - Buffer data
     - Beat address.
   * - 1
     - Cell link copy A
     - Cell.
   * - 2
     - Cell link copy B
     - Cell.
   * - 3
     - Queue links
     - 8,192 times the egress port plus the cell whose link entry failed.

.. list-table:: ``ECC_FIRST`` and ``ECC_LAST``
   :header-rows: 1
   :widths: 12 24 64

   * - Bits
     - Field
     - Meaning
   * - 17:0
     - ``ADDRESS``
     - RAM address of the error.
   * - 25:18
     - ``SYNDROME``
     - SECDED syndrome.
   * - 30
     - ``UNCORR``
     - The error was uncorrectable.
   * - 31
     - ``VALID``
     - The entry holds an error.

Every error event is counted, including several in one cycle. When several
events of one RAM arrive in the same cycle, ``ECC_FIRST`` takes the one from
the lowest-numbered source (buffer sources 0 to 2, then queue ports 0 to 8) and
``ECC_LAST`` the one from the highest. The log and its interrupt status bits
are updated in the third cycle after the event is presented, so a read
performed from then on sees it. A write of 1 to ``ECC_CLEAR`` bit ``r`` zeroes
that RAM's counts and entries. An event presented in the cycle in which the
clear is performed, or in the two cycles before, is logged after the clear.

.. list-table:: ``ECC_INJECT``
   :header-rows: 1
   :widths: 12 16 10 62

   * - Bits
     - Field
     - Access
     - Meaning
   * - 3:0
     - ``ARM``
     - W1S
     - Bit ``r`` arms an injection into the next write of RAM ``r``. It reads
       1 until that write has been done.
   * - 8
     - ``DOUBLE``
     - RW
     - Inject a double-bit error instead of a single-bit error.

``DOUBLE`` applies to every armed RAM and must not change while an arm bit is
set. Writing 1 to an arm bit in the cycle in which its injection completes
arms a new injection.

Buffer occupancy
~~~~~~~~~~~~~~~~

``FREE_CELLS`` reads the free count of the buffer in the cycle in which the
read is performed, and ``LOST_CELLS`` the cells lost to link errors (see Queue
link errors). ``FREE_CELLS_MIN`` is a low-water mark of the same free count,
updated in every cycle. A read returns the lowest free count of the cycles
from the last clear, or from the core reset, up to the cycle before the read.
It therefore never exceeds a ``FREE_CELLS`` value read between the last clear
and the read of ``FREE_CELLS_MIN``, and it also holds a minimum that lasted a
single cycle. The peak occupancy since the clear is 8,192 cells less its
value.

A write to ``FREE_CELLS_MIN`` is answered OKAY and clears it, whatever its data
and strobes. It then holds the free count of the cycle in which the write is
performed and follows lower values from the next cycle on. A new minimum in
the cycle of the write is the value loaded, so it is never lost.

Interrupts
~~~~~~~~~~

``irq_o`` is high while any bit set in ``IRQ_STATUS`` is also set in
``IRQ_ENABLE``, and follows a change of either register by one cycle. Status
bits are set by hardware events and cleared by writing 1. When an event and a
clear of the same bit fall in the same cycle the bit stays set.

.. list-table:: ``IRQ_STATUS`` and ``IRQ_ENABLE``
   :header-rows: 1
   :widths: 12 26 62

   * - Bits
     - Field
     - Set when
   * - 3:0
     - ``ECC_UNCORR``
     - An uncorrectable error is logged for RAM ``r`` (bit ``r``).
   * - 7:4
     - ``ECC_CORR``
     - A correctable error is logged for RAM ``r`` (bit 4 + ``r``).
   * - 8
     - ``CELLS_LOST``
     - ``LOST_CELLS`` increases, after a double-bit error in both copies of a
       cell link or in a step of a queue discard.
   * - 9
     - ``QUEUE_DISCARD``
     - A queue is discarded after a double-bit error in a queue link.
   * - 10
     - ``TBL_DONE``
     - A table command completes.
   * - 11
     - ``WRITE_REFUSED``
     - A write is refused by the bank lock (``BE_RATE``, ``BE_BURST``, a
       ``STREAM_WRITE``, ``TABLE_LENGTH`` or a dispatch entry write), or a
       write of ``SYNC_CYCLE_LEN`` or ``SYNC_CLOSE_DELAY`` is refused while
       ``SYNC_ENABLE`` is 1.
   * - 12
     - ``INJECT_DONE``
     - An armed error injection has been done.
   * - 13
     - ``VALIDATE_DONE``
     - A validation has finished, with any result.
   * - 14
     - ``COMMIT_ACTIVATED``
     - A commit has been activated at its boundary.
   * - 15
     - ``COMMIT_REFUSED``
     - A commit or a start has been refused.
   * - 16
     - ``SYNC_STATE``
     - The synchronization state has changed.

Bits 13 to 15 are set by the reconfiguration controller and bit 16 by the
synchronization unit, under the conditions specified under Reconfiguration and
Synchronization. The event counter inputs are flow controlled, so no counter
event can be lost and no status bit reports an overflow.

Initialization
~~~~~~~~~~~~~~

After a core reset every counter row is cleared by a sweep of ``STREAMS``
cycles, in parallel with the sweeps of the other units. The core is ready, and
``STATUS.READY`` reads 1, in the cycle after every sweep has finished. Every
register is then at its reset value. Events that arrive during the sweep wait
and are counted after it. ``FREE_CELLS`` is meaningful once ready.

.. include:: registers_schedule.rst

.. include:: registers_sync.rst
