Register block
==============

The register block (``scv_regs``) is the APB4 completer of the design. It holds the shadow
configuration, the committed set, the interrupt status and mask, the histogram source, and the
``irq`` line, and it reads the active configuration and the status from the datapath through
``scv_reg_if``. It runs on ``preset_n``. ``rst_n`` closes the datapath window, refuses commits and
clears the status copy described below. The
register map, the access rules and the outcome of every pair of requests that can meet are in the
interface document, and this section covers how the block is built.

Ports
-----

=============================== ========= =============================================================
Port                            Direction Description
=============================== ========= =============================================================
clk                             in        Core clock
preset_n                        in        Synchronous reset of the register block, active low
rst_n                           in        Datapath reset, observed only
psel, penable, pwrite, paddr    in        APB4 request, 16-bit byte address
pwdata, pstrb, pprot            in        Write data and byte strobes; ``pprot`` is not used
pready, prdata, pslverr         out       Registered APB4 response
irq                             out       Registered OR of the enabled interrupt status bits
registers                       regs      ``scv_reg_if``: shadow, committed set, commit, histogram
                                          source, clear and capture requests, window requests and
                                          completions out, active, status, events and window
                                          answers in
=============================== ========= =============================================================

Access handshake
----------------

We decode every access in its first access cycle (``psel`` and ``penable`` high while the handshake
state is idle) and answer in the next cycle with registered ``pready``, ``prdata`` and ``pslverr``.
So a register access has exactly one wait state, and every output of the block comes straight from
a flip-flop. The read mux is combinational from ``paddr`` into the ``prdata`` register. Writes update
their register at the end of the first access cycle.

.. list-table::
   :header-rows: 1

   * - State
     - Lasts
     - What happens
   * - ``APB_IDLE``
     - until an access starts
     - Register access: write or read, go to ``APB_DONE``. Window access that can be sent: raise
       ``window_req``, go to ``APB_REQUEST``. Window access that cannot: answer with an error.
   * - ``APB_REQUEST``
     - 1 cycle
     - ``window_req`` is high, address and data held
   * - ``APB_WAIT``
     - 1 cycle
     - Take ``window_ack`` or ``window_err`` and the read data. No answer, or ``rst_n`` low, gives an
       error.
   * - ``APB_DONE``
     - 1 cycle
     - ``pready`` high with ``prdata`` and ``pslverr``, and ``window_done`` high if the datapath
       acknowledged a window access

The window protocol is fixed at one cycle: the datapath answers a request in the cycle after
``window_req``. Because the register block expects the answer in exactly that cycle, a stale answer
after a ``preset_n`` pulse lands while the block is idle and is ignored, and a datapath reset in
flight can never hang the bus. A window access is sent only when ``rst_n`` is high,
``datapath_ready`` is set and a write has all four strobes set.

``window_done`` tells the datapath that an access it acknowledged has ended with ``pready``, two
cycles after ``window_req``. The monitor takes a log entry off only then. A ``preset_n`` pulse in
``APB_REQUEST`` or ``APB_WAIT`` resets the state before ``pready``, so there is no ``window_done``
and the entry stays for the read that the requester repeats after the reset.

Status copy
-----------

``LINK_STATE``, ``FRAME_LOCKED``, ``FADE`` and every readout come from the monitor's status
snapshot, which is registered once from its sources. The active configuration and the pending flag
come from the supervisor, and we register them once too (``active_snapshot``,
``pending_snapshot``), so a read never mixes two cycles. Without this a read at the end of a
mode-change drain could see the drain's link state next to a cleared ``COMMIT_PENDING``. The copy
belongs with the datapath's status, so ``rst_n`` resets it in the same cycle as the snapshot and
``preset_n`` does not touch it. A read right after ``preset_n`` therefore still shows the running
mode. ``DATAPATH_READY`` is read straight from the monitor, because it is the window's own gate in
the access cycle.

Address decode
--------------

``paddr[15]`` selects the window, and ``paddr[14:2]`` is both the register offset and the window
word address (``window_addr``). Bits 1:0 are ignored. An offset in ``0x100`` to ``0x1FF`` without a
register reads zero with no error, and every other offset without a register gives ``pslverr``.

Field rules
-----------

Each shadow field sits in one register and takes each of its bytes from its own strobe. Nine fields
accept only the values below. A write outside a field's range leaves that field unchanged, while the
other fields of the same write are taken.

.. list-table::
   :header-rows: 1

   * - Field
     - Legal values
   * - ``CFG_MODE.RATE``
     - 0 to 2
   * - ``CFG_MODE.CPE_N``
     - 2 to 8
   * - ``CFG_LOOP.AGC_TARGET``
     - 45 to 90
   * - ``CFG_LOOP.TIMING_GAIN``
     - 6
   * - ``CFG_LOOP.CMA_STEP``
     - 8
   * - ``CFG_LOOP.DD_STEP``
     - 8 to 10
   * - ``CFG_LOOP.FREQ_GAIN``
     - 4 to 8
   * - ``CFG_LOOP.BPSK_GATE``
     - 32 to 64
   * - ``CFG_DOPPLER.WINDOW``
     - 13 to 26

``RATE``, ``CPE_N`` and ``WINDOW`` are limited to what the datapath can run. The loop fields are
limited to the settings with which every loop locks within its state's budget and holds lock at
every legal target. The timing, CMA and DD loops take the target back out of their gains in whole
powers of two, so each still runs at 0.71 to 1.41 times its gain at target 64 (see the equalizer
section). One step of ``TIMING_GAIN`` or ``CMA_STEP`` doubles a gain, and the timing loop's integral
gain grows fourfold, which takes those two loops outside what they tolerate at some target:

* ``CMA_STEP`` 7 reaches 2.8 times the default CMA gain at target 76, where DP-BPSK no longer
  converges within the CMA state's 1,024 cycles, and 9 drops to 0.35 times at target 54, which
  misses that budget in DP-QPSK.
* ``TIMING_GAIN`` 5 cannot hold a clock offset of 50 ppm even at target 64, and 7 reaches 2.8 and
  5.7 times at target 76, where the lock detector keeps dropping (timing recovery section).
* ``DD_STEP`` 8 reaches 2.8 times the default DD gain at target 76, which the DD loop still settles
  at every cadence, and 10 keeps the DD loop at no less than 0.35 times.
* ``FREQ_GAIN`` below 4 acts as 4 in the loop, and above 8 the time constant exceeds the fine
  frequency state's 896 cycles.
* ``BPSK_GATE`` stays above the correlation that the quadrature 45-degree state shows by chance and
  at or below the default, because noise lowers the correlation of a good start (equalizer
  section).

The limits are named in ``scv_pkg`` (``CPE_N_MIN``, ``AGC_TARGET_MIN`` and ``_MAX``, and the same
pair for ``TIMING_GAIN``, ``CMA_STEP``, ``DD_STEP``, ``FREQ_GAIN`` and ``BPSK_GATE``). For example, a
write of ``0x40678640`` to ``CFG_LOOP`` asks for ``DD_STEP`` 7, so ``DD_STEP`` keeps its old value and
the other five fields take the written ones.

The active registers read the status copy of ``registers.active`` through the same packing as the
shadow, so the two layouts cannot drift apart.

``JONES_CONTROL.CAPTURE`` and ``HIST_COMMAND.CLEAR`` work like ``COMMIT`` below: a write of 1 with
``pstrb[0]`` gives a one-cycle ``jones_capture`` or ``hist_clear`` pulse in the cycle after the first
access cycle, together with ``pready``. Neither is refused while ``rst_n`` is low, because the
monitor ignores them in reset. ``HIST_CONTROL.POL`` drives the ``hist_pol`` line directly and is
reset by ``preset_n``. The SNR, pilot error window, time, Jones snapshot and its status are read
from ``registers.status`` like every other readout, so the register block keeps no copy of them.

``CONTROL.COMMIT`` produces a one-cycle ``registers.commit`` pulse in the cycle after the write, and
at the same edge the shadow registers are copied into the committed set. The supervisor copies the
shadow lines in the pulse cycle, so it sees the same values. A commit whose first access cycle finds
``rst_n`` low is refused. It completes with ``pslverr``, gives no pulse and leaves the committed set
alone. A write of ``CONTROL`` without ``COMMIT`` set, or without ``pstrb[0]``, is no commit and
completes without an error at any time.

Committed set
-------------

The committed set is reset by ``preset_n`` to ``CFG_DEFAULT`` and takes the shadow registers with
every accepted commit. It goes to the supervisor on the ``committed`` lines of ``scv_reg_if``, and the
supervisor loads the active configuration from it in the first cycle after ``rst_n``. The
``shadow`` lines carry the shadow registers at all times.

Interrupt
---------

``IRQ_STATUS`` is updated every cycle as the old status without the bits that a write clears, ORed
with ``registers.event_pulse``. The OR comes last, so a cause and its clear in the same cycle leave
the bit set. ``irq`` is registered from the status and the enable, one cycle behind them.

Tests
-----

``make test-regs`` runs ``dv/unit/regs/test_regs.py`` on the block alone, with the checker bound.
The expected values come from the tables of the interface document, typed into the test, and from
the register header.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``reset_values``
     - Every register reads its reset value, with one wait state and no error
   * - ``access_types``
     - 120 random writes with random strobes against a model of the field rules, the shadow lines
       against the same model, read-only writes ignored without error, enable mask strobes,
       reserved space, one commit pulse per commit
   * - ``loop_field_ranges``
     - ``CFG_LOOP`` writes at each bound of its six fields and one past it, each with the other
       fields changed, the all-zero and all-one words, single-byte writes, and the committed set
       after a commit
   * - ``error_responses``
     - Unmapped offsets, window errors, window read data with three wait states, partial window
       writes, window closed while ``datapath_ready`` or ``rst_n`` is low (no request sent), no answer
   * - ``interrupts``
     - Set, mask, line, clear, strobed clear, a set against its own clear for three causes, every
       cause on the line
   * - ``readouts``
     - Random status (pilot counts, signal amplitude, SNR, pilot error window, time, Jones snapshot
       and its status included) and active configuration at every documented position and offset
   * - ``register_reset_in_traffic``
     - ``preset_n`` in the access phase of a write, held over by the requester, six times with
       random traffic before it, then every reset value
   * - ``first_access_after_reset``
     - Read and write in the first cycle after ``preset_n``, register and window access in the first
       cycle after ``rst_n``
   * - ``header_matches_rtl``
     - Offsets and reset values of every register of ``sw/include/scv_regs.h`` against the
       document, every readout and monitor field's shift and mask, the window addresses, sizes and
       log fields, each configuration field (slip-rate fields included) written through the header's
       mask and seen in its struct field
   * - ``committed_set``
     - The committed set on the lines while ``rst_n`` is low and up to the release, the shadow after
       it, shadow writes after a commit kept out, a commit while ``rst_n`` is low refused with
       ``pslverr`` and no pulse, commits in the first cycle after ``rst_n`` and after ``preset_n``,
       the committed set back to the defaults after ``preset_n``

   * - ``monitor_requests``
     - One capture and one clear pulse with ``pready`` per write of bit 0, none without the bit or
       its strobe, both registers reading zero, ``HIST_CONTROL.POL`` with its strobe, the line and
       pulses low during ``preset_n`` and ``hist_pol`` back to X after it, a capture in the first
       cycle after ``preset_n`` and a clear while ``rst_n`` is low
   * - ``status_from_one_cycle``
     - A stand-in supervisor and snapshot at the end of a mode-change drain, with ``STATUS`` and
       ``ACTIVE_MODE`` read at first access cycles from three before to three after the change,
       each showing the cycle before its first access cycle, then reads right after ``preset_n``
       (running set) and in and right after a one-cycle ``rst_n`` (running, then reset values)

Result of the last run: 12 passed, 0 failed. The checker ``scv_regs_checker`` asserts the APB rules
(setup then access, access held until ``pready``, ``pready`` only in an access and for one cycle,
``pslverr`` only with ``pready``, nothing while ``preset_n`` is low), the one-cycle window request,
``window_done`` only with the error-free ``pready`` two cycles after a request, that a cause always
lands in the status, that ``irq`` follows the enabled status, and that the capture and clear
requests are one-cycle pulses that follow a write and stay low in reset.
