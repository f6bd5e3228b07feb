Acquisition control
===================

The acquisition unit (``imt_crx_acq``) decides from the pilot unit's events
whether the equalizer adapts blindly or from decisions, when the taps and
the frequency start again, and whether the receiver is locked. It makes
every decision at a release of the pilot unit, from counts of released
words, so its behaviour depends on the word sequence only and never on
valid gaps.

States
------

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Pilot unit
     - Adaptation
   * - CMA
     - CRX_ST_CMA (0)
     - Idle
     - CMA
   * - LANE
     - CRX_ST_LANE (1)
     - Lane search
     - CMA
   * - SYNC
     - CRX_ST_SYNC (2)
     - PRBS checkers
     - CMA
   * - LOCKED
     - CRX_ST_LOCKED (3)
     - Tracking
     - Decision directed

The datapath reset starts the unit in CMA.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``cfg_cma_words[15:0]``
     - in
     - Releases spent in CMA before LANE (0 acts as 1)
   * - ``cfg_sync_timeout[15:0]``
     - in
     - Releases in SYNC without a sync before LANE again (0 disables)
   * - ``cfg_acq_timeout[15:0]``
     - in
     - Releases without lock before a full restart (0 disables)
   * - ``cfg_loss_limit[3:0]``
     - in
     - Event words in the loss window that drop lock (0 disables)
   * - ``cfg_hold_cma``
     - in
     - Holds the unit in CMA
   * - ``cfg_restart``
     - in
     - Restart command
   * - ``pil_ev_*``
     - in
     - Events of the released word (chapter "Pilot unit")
   * - ``acq_state[1:0]``, ``acq_locked``
     - out
     - State, and 1 when it is LOCKED
   * - ``acq_out_locked``
     - out
     - ``acq_locked`` delayed to the output words, drives ``crx_lock``
   * - ``acq_restart``, ``acq_reinit_all``, ``acq_reinit_y``, ``acq_freq_reload``
     - out
     - One-cycle decisions
   * - ``acq_ev_lock_gain``, ``acq_ev_lock_loss``
     - out
     - One-cycle events

Timing
------

The unit works only in cycles with ``pil_ev_valid``. It computes the next
state from the events of that cycle and registers it at the end of the
cycle, so ``acq_state``, ``acq_locked`` and the one-cycle outputs change in
the cycle after ``pil_ev_valid`` and nowhere else. The pilot unit sees the
new state at its next release, also with gap-free input. The one-cycle
outputs of release w are the decisions of word w in the sense of the word
timing rules of the chapter "Receiver microarchitecture".

``acq_out_locked`` is ``acq_locked`` delayed by CRX_DEM_LAT + 1 cycles, the
time from a release (``pil_ev_valid``) to the cycle in which the released
word is on ``crx_out``. With each output word it therefore shows the state
in which that word was released, and it changes in the cycle after the
word whose events changed the state. The datapath reset clears it.

Counters
--------

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts
     - Cleared
   * - State count
     - Releases since the state was entered, this one included, except
       releases in CMA whose word has ``CRX_WFLAG_LOS`` set
     - On every change of state, on an acquisition timeout and on restart
   * - Acquisition count
     - Releases made while not LOCKED, this one included, except releases
       whose word has ``CRX_WFLAG_LOS`` set
     - On entering LOCKED, on an acquisition timeout and on restart
   * - Loss window
     - Event words among the last 64 (CRX_LOSS_WINDOW) LOCKED releases
     - On entering LOCKED

The state and acquisition counts are 16 bits wide and saturate at 65535.
The loss window count is 7 bits wide and cannot overflow. An event word is a LOCKED release
with ``pil_ev_disagree`` or ``pil_ev_slip`` set (a word with both counts
once). The loss window is a shift register of one bit per LOCKED release,
so it holds exactly the releases since LOCKED was entered when there are
fewer than 64.

Transitions
-----------

At every release the rules below are tried in order, with the counts
including the current release. The first that applies sets the next state.

.. list-table::
   :header-rows: 1

   * - Rule
     - Condition
     - Next state and outputs
   * - Restart
     - The local copy has ``cfg_restart`` set and was taken at this
       release
     - CMA, ``acq_restart``, ``acq_reinit_all``, ``acq_freq_reload``
   * - Hold
     - ``cfg_hold_cma``
     - CMA
   * - Acquisition timeout
     - Not LOCKED, ``pil_ev_flags`` without ``CRX_WFLAG_LOS``, timeout
       nonzero, acquisition count >= timeout
     - CMA, ``acq_reinit_all``, ``acq_freq_reload``
   * - Loss of signal
     - LOCKED and ``pil_ev_flags`` has ``CRX_WFLAG_LOS``
     - CMA
   * - Loss limit
     - LOCKED, limit nonzero, loss window count >= limit
     - CMA
   * - CMA done
     - CMA, ``pil_ev_flags`` without ``CRX_WFLAG_LOS``, and state count
       >= ``cfg_cma_words`` (at least 1)
     - LANE
   * - Lane found
     - LANE and ``pil_ev_lane_ok``
     - SYNC
   * - Sync
     - SYNC and ``pil_ev_sync_ok``
     - LOCKED
   * - Singularity
     - SYNC and ``pil_ev_singular``
     - CMA, ``acq_reinit_y``
   * - Sync timeout
     - SYNC, timeout nonzero, state count >= timeout
     - LANE
   * - None
     -
     - Unchanged

``acq_ev_lock_gain`` is set for one cycle when the state becomes LOCKED and
``acq_ev_lock_loss`` when it leaves LOCKED, whatever the rule. While the
hold is set, the state count and the acquisition count stay at 0, so CMA
runs its full length after the hold ends and no timeout is pending. A lane failure keeps LANE, and the pilot unit starts a
new search. A lock loss keeps the current taps.

Local settings
--------------

The unit copies all its ``cfg_*`` inputs at every release of a word whose
tag is a multiple of CRX_COMMIT_WORDS, and that release uses the new copy.
Because ``cfg_restart`` is a command that is 1 for exactly one commit
interval, it takes effect at exactly one release. After the datapath reset
the copy holds zeros.

Reset values
------------

After the datapath reset the state is CMA, all counters and the loss
window are 0, and every one-cycle output and ``acq_out_locked`` are 0.

Verification
------------

The pilot unit testbench (chapter "Pilot unit", section "Unit testbench")
runs two acquisition units and checks the state at every release and every
one-cycle output against its own reading of the rules above. Its scenarios
reach every state and rule but the loss limit with a limit of 0 and the
saturation of the counts.

