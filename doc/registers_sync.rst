Synchronization registers
~~~~~~~~~~~~~~~~~~~~~~~~~

The registers from 0x0B00 to 0x0BFF configure and observe clock
synchronization, whose behaviour is specified under Synchronization. Master
registers are repeated for master identifier ``m`` = 0 to 7. Writes to
read-only registers and accesses to unmapped offsets in this region complete
with SLVERR and change nothing, and such reads return zero. Bits not listed
read as zero and ignore writes. A write takes effect in the cycle after the
access is performed, and the whole 32-bit word is written whatever the byte
strobes. A write of ``SYNC_CYCLE_LEN`` or ``SYNC_CLOSE_DELAY`` performed while
``CONTROL.SYNC_ENABLE`` is 1 completes with SLVERR, changes nothing and sets
``IRQ_STATUS.WRITE_REFUSED``. Such a write while ``SYNC_ENABLE`` is 0 is
always taken.

.. list-table::
   :header-rows: 1
   :widths: 16 26 8 14 36

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x0B00
     - ``SYNC_STATUS``
     - RO
     - 0x0000_0004
     - State, readings and close counters (below).
   * - 0x0B04
     - ``SYNC_COLLECTION``
     - RO
     - 0x0
     - Number of the open collection, modulo 2^32.
   * - 0x0B08
     - ``SYNC_OFFSET``
     - RO
     - 0x0
     - o8 of the last usable collection, signed, 1/256 ns.
   * - 0x0B0C
     - ``SYNC_RATE``
     - RO
     - 0x0
     - Rate adjustment a, signed, 2^-32 ns per core cycle.
   * - 0x0B10
     - ``SYNC_CYCLE_LEN``
     - RW
     - 50,000
     - [29:0] integration cycle length L in ns.
   * - 0x0B14
     - ``SYNC_CLOSE_DELAY``
     - RW
     - 10,000
     - [29:0] close delay D in ns.
   * - 0x0B18
     - ``SYNC_WINDOW``
     - RW
     - 1,000
     - [19:0] acceptance bound in ns.
   * - 0x0B1C
     - ``SYNC_PRECISION``
     - RW
     - 16
     - [15:0] precision bound in ns.
   * - 0x0B20
     - ``SYNC_LIMITS``
     - RW
     - 0x0003_0403
     - Masters and cycle counts (below).
   * - 0x0B24
     - ``SYNC_GAIN``
     - RW
     - 0x0000_0A09
     - [4:0] ``KP_SHIFT``, [12:8] ``KI_SHIFT``.
   * - 0x0B28
     - ``SYNC_RATE_LIMIT``
     - RW
     - 0x0040_0000
     - [23:0] limit of a, 2^-32 ns per core cycle.
   * - 0x0B40
     - ``SYNC_DROP_STEP``
     - RO
     - 0x0
     - Records ignored for reason ``STEP``.
   * - 0x0B44
     - ``SYNC_DROP_MALFORMED``
     - RO
     - 0x0
     - Records ignored for reason ``MALFORMED``.
   * - 0x0B48
     - ``SYNC_DROP_SOURCE``
     - RO
     - 0x0
     - Records ignored for reason ``SOURCE``.
   * - 0x0B4C
     - ``SYNC_DROP_CYCLE``
     - RO
     - 0x0
     - Records ignored for reason ``CYCLE``.
   * - 0x0B50
     - ``SYNC_DROP_WINDOW``
     - RO
     - 0x0
     - Records ignored for reason ``WINDOW``.
   * - 0x0B54
     - ``SYNC_DROP_DUPLICATE``
     - RO
     - 0x0
     - Records ignored for reason ``DUPLICATE``.
   * - 0x0B60
     - ``SYNC_CLOSES``
     - RO
     - 0x0
     - Collections closed.
   * - 0x0B64
     - ``SYNC_SHORT``
     - RO
     - 0x0
     - Closes with fewer than ``MIN_MASTERS`` readings.
   * - 0x0B68
     - ``SYNC_SPREAD``
     - RO
     - 0x0
     - Closes that failed the spread check.
   * - 0x0B6C
     - ``SYNC_STEPS``
     - RO
     - 0x0
     - Steps requested by the synchronization unit.
   * - 0x0B80 + 16m
     - ``SYNC_MASTER_CONFIG``
     - RW
     - 0x0
     - [0] ``ENABLE``, [7:4] ``PORT``, [27:16] ``STREAM``.
   * - 0x0B84 + 16m
     - ``SYNC_MASTER_DELAY``
     - RW
     - 0x0
     - Link delay in ns, unsigned.
   * - 0x0B88 + 16m
     - ``SYNC_MASTER_ACCEPTED``
     - RO
     - 0x0
     - Readings accepted from master ``m``.
   * - 0x0B8C + 16m
     - ``SYNC_MASTER_OFFSET``
     - RO
     - 0x0
     - Offset of the last accepted reading of master ``m``, signed ns,
       saturated to 32 bits.

.. list-table:: ``SYNC_STATUS``
   :header-rows: 1
   :widths: 12 24 64

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``STATE``
     - 0 ``COLDSTART``, 1 ``INTEGRATING``, 2 ``SYNCHRONIZED``, 3 ``LOST``.
   * - 2
     - ``SYNCED``
     - The synchronized flag given to the time base.
   * - 7:4
     - ``COUNT``
     - Accepted readings n of the last closed collection.
   * - 11:8
     - ``GOOD``
     - Consecutive good closes, held at 15.
   * - 15:12
     - ``BAD``
     - Consecutive closes counted as bad in the current state, held at 15.

.. list-table:: ``SYNC_LIMITS``
   :header-rows: 1
   :widths: 12 24 64

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``MIN_MASTERS``
     - Fewest readings of a usable collection (reset 3).
   * - 11:8
     - ``SYNC_CYCLES``
     - Consecutive good closes from ``INTEGRATING`` to ``SYNCHRONIZED``
       (reset 4).
   * - 19:16
     - ``LOSS_CYCLES``
     - Consecutive bad closes that leave ``INTEGRATING`` or ``SYNCHRONIZED``
       (reset 3).

The counters and ``SYNC_MASTER_OFFSET`` change only while ``SYNC_ENABLE`` is 1.
A master configuration written while a record of that master is in the unit's
pipeline may apply to that record or not.
