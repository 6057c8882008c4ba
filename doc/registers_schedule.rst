Schedule registers
~~~~~~~~~~~~~~~~~~

The registers from 0x0A00 to 0x0AFF control validation, commits and the
dispatch tables. Their behaviour is specified under Reconfiguration and
Time-triggered dispatch. Table registers are repeated for bank ``b`` = 0, 1 and
MAC port ``p`` = 0 to 7.

.. list-table::
   :header-rows: 1
   :widths: 22 20 8 14 36

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x0A00
     - ``SCHED_COMMAND``
     - CMD
     - 0x0
     - Validate, commit and abort.
   * - 0x0A04
     - ``SCHED_STATUS``
     - RO
     - 0x0000_0300
     - Validation, commit and bank state.
   * - 0x0A08
     - ``COMMIT_CYCLE``
     - RW
     - 0x0
     - Boundary cycle of the next ``COMMIT``.
   * - 0x0A0C
     - ``SCHED_RESULT``
     - RO
     - 0x0
     - [3:0] outcome of the last start, commit or abort.
   * - 0x0A10
     - ``VALIDATE_RESULT``
     - RO
     - 0x0
     - Result of the last validation.
   * - 0x0A14
     - ``ACTIVATED_CYCLE``
     - RO
     - 0x0
     - Boundary cycle of the last activation.
   * - 0x0A20
     - ``ENTRY_SELECT``
     - RW
     - 0x0
     - Bank, port and index of the entry command.
   * - 0x0A24
     - ``ENTRY_OFFSET``
     - RW
     - 0x0
     - [29:0] offset argument of an entry write.
   * - 0x0A28
     - ``ENTRY_STREAM``
     - RW
     - 0x0
     - [11:0] stream argument of an entry write.
   * - 0x0A2C
     - ``ENTRY_COMMAND``
     - CMD
     - 0x0
     - [1:0] entry command.
   * - 0x0A30
     - ``ENTRY_STATUS``
     - RO
     - 0x0
     - [0] ``BUSY``, an entry command is in progress.
   * - 0x0A34
     - ``ENTRY_RES_OFFSET``
     - RO
     - 0x0
     - [29:0] offset read by the last entry read.
   * - 0x0A38
     - ``ENTRY_RES_STREAM``
     - RO
     - 0x0
     - [11:0] stream and [16] ``next_cycle`` read by the last entry read.
   * - 0x0A80 + 0x20 b + 0x4 p
     - ``TABLE_LENGTH``
     - RW
     - 0x0
     - [10:0] entries in use in the table of port ``p``, bank ``b``.
   * - 0x0AC0 + 0x20 b + 0x4 p
     - ``LARGEST_GAP``
     - RO
     - 0x3FFF_FFFF
     - [29:0] largest usable gap recorded by the validator.

Offsets in the region that are not listed are unmapped.

.. list-table:: ``SCHED_COMMAND``
   :header-rows: 1
   :widths: 12 24 64

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``OP``
     - 0 none, 1 ``VALIDATE``, 2 ``COMMIT``, 3 ``ABORT``.
   * - 8
     - ``BANK``
     - Bank validated while the schedule is stopped. Ignored while it runs.

A ``VALIDATE`` while a validation, an entry command or a ``STREAM_WRITE`` table
command is in progress, or of a bank that is not writable, and an ``ABORT``
while no commit is armed, complete with SLVERR and change nothing. ``COMMIT`` always completes with OKAY, and its
outcome (``ARMED`` or a refusal code) is in ``SCHED_RESULT`` before the write
response is sent.

.. list-table:: ``SCHED_STATUS``
   :header-rows: 1
   :widths: 12 24 64

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``VALIDATING``
     - A validation is in progress.
   * - 1
     - ``ARMED``
     - A commit is armed and its commit point not yet reached.
   * - 2
     - ``PENDING``
     - A commit has passed its commit point and not yet activated.
   * - 3
     - ``RETIRING``
     - The retire interval after an activation runs.
   * - 4
     - ``RUNNING``
     - The schedule is started.
   * - 5
     - ``ACTIVE_BANK``
     - The active bank.
   * - 7:6
     - ``VALIDATED``
     - Validated state of bank 0 (bit 6) and bank 1 (bit 7).
   * - 9:8
     - ``WRITABLE``
     - Bank 0 (bit 8) and bank 1 (bit 9) can be written.
   * - 10
     - ``ENTRY_BUSY``
     - Copy of ``ENTRY_STATUS.BUSY``.

.. list-table:: ``SCHED_RESULT`` codes
   :header-rows: 1
   :widths: 8 20 72

   * - Code
     - Name
     - Meaning
   * - 0
     - ``NONE``
     - No start, commit or abort since reset.
   * - 1
     - ``STARTED``
     - The schedule was started.
   * - 2
     - ``ARMED``
     - The last commit is armed.
   * - 3
     - ``PENDING``
     - The last commit has passed its commit point.
   * - 4
     - ``ACTIVATED``
     - The last commit has been activated.
   * - 5
     - ``ABORTED``
     - The last commit was aborted, or ended by a stop.
   * - 6, 8 to 15
     - refusals
     - ``WRITE_PENDING`` (6), ``NOT_STARTED``, ``BUSY``, ``NOT_VALIDATED``,
       ``SHORT_CYCLE``, ``STEPPED``, ``UNSYNC``, ``LATE``, ``SYNC_LOST`` (8 to
       15), as listed under Commit and activation.

A ``BUSY`` refusal replaces the code of the armed or pending commit, which
goes on and later reports ``PENDING`` and ``ACTIVATED``.

.. list-table:: ``VALIDATE_RESULT``
   :header-rows: 1
   :widths: 12 24 64

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``CODE``
     - Validation result code (0 ``OK``).
   * - 8
     - ``BANK``
     - The bank validated.
   * - 15:12
     - ``PORT``
     - Port of the first failure.
   * - 27:16
     - ``INDEX``
     - Entry index or stream of the first failure.
   * - 31
     - ``DONE``
     - A validation has completed since reset.

The fields change when a validation completes, in the same cycle as
``VALIDATING`` falls and ``IRQ_STATUS.VALIDATE_DONE`` is set. Fields other
than ``CODE``, ``BANK`` and ``DONE`` are zero for ``OK`` and ``INTERRUPTED``.

.. list-table:: ``ENTRY_SELECT``
   :header-rows: 1
   :widths: 12 24 64

   * - Bits
     - Field
     - Meaning
   * - 9:0
     - ``INDEX``
     - Entry index.
   * - 18:16
     - ``PORT``
     - MAC port.
   * - 24
     - ``BANK``
     - Bank.

.. list-table:: ``ENTRY_COMMAND``
   :header-rows: 1
   :widths: 12 24 64

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``OP``
     - 1 ``READ``, 2 ``WRITE``. 0 and 3 complete with SLVERR.

An entry command copies ``ENTRY_SELECT`` and, for a write, ``ENTRY_OFFSET``
and ``ENTRY_STREAM`` when it starts, and sets ``BUSY`` until it is done. A
write stores ``next_cycle`` 0. A read loads ``ENTRY_RES_OFFSET`` and
``ENTRY_RES_STREAM``. An entry command completes with SLVERR and changes
nothing while ``BUSY`` is 1, for a port of ``MAC_PORTS`` or more or an index of
``DISPATCH_ENTRIES`` or more, and
for a write to a bank that is not writable, which also sets
``IRQ_STATUS.WRITE_REFUSED``. Any index below ``DISPATCH_ENTRIES`` can be
read and written whatever the table length.

A write of ``TABLE_LENGTH`` above ``DISPATCH_ENTRIES`` completes with SLVERR
and changes nothing, and so does a write to a bank that is not writable, which
also sets ``IRQ_STATUS.WRITE_REFUSED``.

The schedule adds three interrupt status bits:

.. list-table:: Schedule interrupts
   :header-rows: 1
   :widths: 12 26 62

   * - Bits
     - Field
     - Set when
   * - 13
     - ``VALIDATE_DONE``
     - A validation completes, whatever its result.
   * - 14
     - ``COMMIT_ACTIVATED``
     - A commit is activated.
   * - 15
     - ``COMMIT_REFUSED``
     - A start or a commit is refused, when the command is performed or
       later while the commit is armed.
