=====================================================
usher-demod: control path test plan (issue, cfg, RF)
=====================================================

Unit tests of ``usher_issue``, ``usher_cfg_store`` and ``usher_ctx_rf``, the bound
control checkers, and the deliberate test bugs that show each checker firing. Expected
values come from references written in the testbenches from the specification
(Interfaces; Context pipeline: Stages, Issue stage, Configuration; Errors and reset;
Clocking and power; Unit interfaces), never from the RTL. Seeds are named in
``tests/cases/ctrl_seeds.txt``. Tests are registered in ``tests/unit/ctrl.mk`` and run
by ``make test``.

Tests
=====

==============================  =========================  =========  ==============================================
test                            unit, parameters           simulator  what it checks
==============================  =========================  =========  ==============================================
unit_issue                      usher_issue, CHANNELS=8    Verilator  every output, every cycle, against a cycle-level
unit_issue_ch1                  CHANNELS=1                 Verilator  reference of the Issue stage rules (input drop
unit_issue_ch16                 CHANNELS=16                Verilator  of bad and disabled channels, skid, cfg wait,
unit_issue_icarus               CHANNELS=8                 Icarus     hazard, restart hand-over, registered ready,
unit_issue_ch1_icarus           CHANNELS=1                 Icarus     cfg_apply_allowed); P1..P9 occupancy rebuilt
unit_issue_ch16_icarus          CHANNELS=16                Icarus     from the unit's own issue outputs
unit_issue_reset_ready          CHANNELS=8                 Verilator  s_smp_ready high in the first cycle after reset
unit_issue_cfg_rate             usher_issue, CHANNELS=16   Verilator  usher_issue and usher_cfg_store connected as
unit_issue_cfg_rate_ch8         CHANNELS=8                 Verilator  in usher_demod, steady 16-slot multiplexer at
unit_issue_cfg_rate_icarus      as unit_issue_cfg_rate     Icarus     one sample per clock, 7 cfg writes to channel
unit_issue_cfg_rate_ch8_icarus  as _ch8                    Icarus     5 at each of the 16 offsets against its slot
                                                                      (enable at 64 and 1 kbit/s, disable, rejected
                                                                      frame length and bit rate); s_smp_ready never
                                                                      low outside reset; every cycle against the
                                                                      issue-stage reference model and reference
                                                                      enables, restart flags and settings; cfg_error
                                                                      once per rejected write
unit_cfg_store                  CHANNELS=8, PHASE_W=24,    Verilator  validation table at frame_len 0, 1, MAXLEN,
                                MAXLEN=256                            MAXLEN+1, 65535 x bit_rate BIT_RATE_MIN-1,
unit_cfg_store_ch1              1, 20, 1                   Verilator  BIT_RATE_MIN, BIT_RATE_MAX, BIT_RATE_MAX+1 x
unit_cfg_store_ch16             16, 28, 1024               Verilator  enable 0/1; bad channel; deferred apply; other
unit_cfg_store_icarus           as unit_cfg_store          Icarus     channels untouched; restart set and cleared;
unit_cfg_store_ch1_icarus       as _ch1                    Icarus     registered s_cfg_ready; reset in operation
unit_cfg_store_ch16_icarus      as _ch16                   Icarus
unit_cfg_store_sync0            8, 24, 256, SYNC_ERRS=0    Verilator  as unit_cfg_store, at both ends of the
unit_cfg_store_sync7            8, 24, 256, SYNC_ERRS=7    Verilator  SYNC_ERRS range (sync-word check, below)
unit_cfg_store_sync7_icarus     as _sync7                  Icarus
unit_cfg_store_reset_ready      8, 24, 256                 Verilator  s_cfg_ready high in the first cycle after reset
unit_cfg_store_accepted_bad     8, 24, 256                 Verilator  cfg_accepted at the handshake of a dropped write
unit_ctx_rf                     ENTRIES x WIDTH = 1x1,     Verilator  writes land only in the addressed entry, read
unit_ctx_rf_icarus              1x33, 8x87, 8x5, 16x85,    Icarus     is combinational, entries hold without a write,
                                16x28                                 each entry's gate pulses only for its writes
unit_ctrl_bind                  usher_demod, CHANNELS=8    Verilator  random control traffic into the block with the
                                                                      three control checkers bound (see below)
==============================  =========================  =========  ==============================================

Every testbench has a cycle watchdog, starts from Verilator's random initial state
(``+verilator+rand+reset+2`` with a named seed) and leaves it through reset; the issue
and cfg tests also reset in operation (``unit_issue_cfg_rate`` resets only at its start).
Figures printed (``FIGURE`` lines, measured by ``make test``): ``issue_mux_stalls``
(16-slot multiplexer, one sample per clock, stall_cycles must be 0 for CHANNELS 1, 8 and
16), ``issue_round_robin_stalls`` (seven channels back to back: 0 stalls; six: stalls
required), ``issue_cfg_rate`` (``make test``, unit_issue_cfg_rate and its Icarus run at
CHANNELS 16: 128 writes, 32 rejected, s_smp_ready low outside reset in 0 cycles, 0
multiplexer slips, 5,527 samples issued, 80 with the restart flag, 7 heads going on in the
apply cycle at offset 0; unit_issue_cfg_rate_ch8 and its Icarus run at CHANNELS 8: 120,
32, 0, 0, 2,623, 72 and 7), ``issue_coverage``,
``cfg_store_validation`` (16 of the 40 edge writes rejected), ``cfg_store_sync_check``
(below), ``cfg_store_coverage``, ``ctx_rf_coverage``, ``ctrl_bind_coverage``. Each
coverage line is also checked: a rule never exercised fails the test.

Sync-word check (Configuration, sync-word check: an enabling write is accepted only if
SYNC_ERRS < d_k and d_k + k < 32 - SYNC_ERRS for every k = 1 .. 8). The cfg-store bench
counts d_k bit by bit and writes, with valid frame length and bit rate:

* 37 named words with their typed-in d_1 .. d_8, whose verdict is also derived from the
  typed figures: words rejected at k = 1 (0x0000FFFF, 0x55555555, ...), words rejected at
  k >= 2 (0x33333333, 0x0F0F0F0F, 0x00FF00FF, 0x5555555F), words that pass k = 1 and fail
  at SYNC_ERRS = 2 at one k of 2 .. 8 only, at the same-polarity limit (d_k = 2, e.g.
  0xE2E2E2CA at k = 8) or at the inverted one (d_k + k = 30, e.g. 0xB2CD32C5 at k = 8),
  words accepted one step inside each limit (e.g. 0x171717DF: d_8 = 3; 0x11FE01BF:
  d_8 + 8 = 29), and 0x1ACFFC1D and 0xFE6B2840, accepted at every SYNC_ERRS. At
  SYNC_ERRS = 2, 29 of the 37 are rejected;
* two drawn words of every transition count d_1 = 0 .. 31;
* at every k = 1 .. 8 and for both limits, two drawn words exactly at the limit (d_k =
  SYNC_ERRS, or d_k + k = 32 - SYNC_ERRS; periodic or anti-periodic with period k, with
  SYNC_ERRS bits flipped at the word's ends) and two one step inside it;
* two disable writes, which are not checked.

``FIGURE cfg_store_sync_check`` gives the writes, the rejected ones (reference count
against the expected count) and how many were rejected at the same-polarity limit, at the
inverted limit, and with k = 1 passed; each of those three must be nonzero (``make test``,
unit_cfg_store at SYNC_ERRS = 2: 163 writes, 75 rejected; 59, 40 and 45). The random traffic
sends one sync word in six at or next to a limit at a random k. ``unit_issue_cfg_rate``
and the bound ``usher_cfg_store_ref_checker`` apply the same rule in their references.

Tolerances and choices, all from the specification's silence:

* ``bad_channel``, ``cfg_error`` and ``apply_valid`` are pulses with no cycle fixed by
  the specification: each must come once per cause, in the cause's cycle or the next.
* After a disable apply a channel's settings are not compared (they are never read while
  it is disabled); every other channel's settings are compared every cycle.
* The registered-ready checks see only inputs that move between clock edges (benches
  drive on the falling edge); a path from an input that changes at the rising edge is
  not seen.
* The ``usher_ctx_rf`` gate check is white box: it probes ``g_entry[k].u_entry_gate``.
* The sticky error flags live in ``usher_demod``, not in ``usher_cfg_store`` (whose
  ``cfg_error`` is a pulse): stickiness, set-wins-over-clear and clear by ``err_clear``
  and ``rst`` are checked by ``usher_pipeline_checker`` in ``unit_ctrl_bind`` and in every
  Verilator top-level run, and ``unit_ctrl_bind`` checks at the ports that a bad sample
  or rejected write raises ``err_input``. No Icarus test checks them.

Bound checkers
==============

Concurrent SVA in ``tests/checkers``, bound by ``usher_bind_ctrl.sv``; Verilator only
(Icarus has no ``bind`` and no concurrent SVA, so the ``_icarus`` tests run the benches
alone). Top-level Verilator builds compile every file there.

``usher_issue_checker`` (in ``usher_issue``)
   s_smp valid held and payload stable until ready (an assumption on the input: a
   failure points at the source); s_smp_ready changes only at a clock edge; a sample
   enters P1 only when no sample of its channel occupies P1..P6; no bad or disabled
   channel issued; issue_restart equals the channel's restart flag; cfg apply never
   allowed while the held channel is in P1..P9; outputs known after reset.
``usher_cfg_store_checker`` (in ``usher_cfg_store``)
   s_cfg valid and payload held; s_cfg_ready never high while a write is held, high when
   the register is empty (not in the first cycle after reset, see Known issues), changes
   only at a clock edge; cfg_accepted only at a handshake and at every handshake of a
   channel below CHANNELS; a held write stays until allowed, leaves when allowed, and
   applies only when its channel has nothing in P1..P9; enables and restart flags change
   only at an apply of their channel; the channel's first issued sample clears its flag.
``usher_pipeline_checker`` (in ``usher_demod``)
   the issue stage's scoreboard (the design's one copy of every stage's valid bit and
   channel) equals the checker's own copy, shifted on from the P1 register; on that copy,
   at most one sample of a channel in P1..P7 and cfg apply only with the channel out of
   P1..P9; no bank clock gate of P2..P9 enabled without a valid sample in the stage
   before it, no write of partition A, B, C or D without a valid sample in its writing
   stage, and no P9 word or status event without a valid P9 (the stage tags in the gated
   banks are not reset);
   m_frm valid held and payload stable until ready; first opens a frame, words of one
   channel, at most MAXLEN words, sum_ok only on the last word; err_input and
   err_overrun rise only on their causes, are set by them and fall only on err_clear or
   rst; flags, lock, m_frm_valid and stage valids clear after reset; lock only for
   enabled channels.

The per-channel rules of the cfg checker compare against explicit previous-cycle
registers: with Verilator 5.052, ``$past`` and ``|=>`` inside a generate loop on
generate-local wires fired on correct behaviour.

Deliberate test bugs
====================

These are deliberate test bugs, run by ``make ctrl-planted``: each copies the sources
into ``build/unit_ctrl/planted/<name>``, edits the copy (never the product), builds the
harness with the control checkers and passes only if the run fails with the named
checker's message. A build error is not counted as caught.

===========================  =======  ====================================  ===================================================  =======================================
name                         harness  file                                  edit                                                 caught by
===========================  =======  ====================================  ===================================================  =======================================
issue_hazard_window          issue    rtl/usher_issue.v                     ``< HAZARD_STAGES`` becomes ``< HAZARD_STAGES - 1``  issue checker: hazard
issue_disabled_issued        issue    rtl/usher_issue.v                     head_issue without ``head_enabled``                  issue checker: disabled issued
issue_bad_channel_issued     issue    rtl/usher_issue.v                     issue_channel ``| 4'd8``                             issue checker: bad channel issued
issue_ready_combinational    issue    rtl/usher_issue.v                     s_smp_ready ``|| !s_smp_valid``                      issue checker: ready between edges
issue_restart_lost           issue    rtl/usher_issue.v                     issue_restart_next takes ``1'b0``                    issue checker: restart hand-over
issue_apply_in_flight        issue    rtl/usher_issue.v                     cfg_apply_allowed without the in-flight term         issue checker: apply while in flight
tb_smp_source_ignores_ready  issue    tests/unit/issue/tb_issue.sv          source moves on without ready                        issue checker: source protocol
cfg_apply_not_allowed        cfg      rtl/usher_cfg_store.v                 apply_now without ``cfg_apply_allowed``              cfg checker: held cfg left
cfg_restart_kept             cfg      rtl/usher_cfg_store.v                 restart flag not cleared by the sample               cfg checker: restart survived
cfg_enable_every_channel     cfg      rtl/usher_cfg_store.v                 enable_next on any channel's apply                   cfg checker: enable changed
cfg_ready_combinational      cfg      rtl/usher_cfg_store.v                 s_cfg_ready ``|| !s_cfg_valid``                      cfg checker: s_cfg_ready
tb_cfg_source_ignores_ready  cfg      tests/unit/cfg_store/tb_cfg_store.sv  source moves on without ready                        cfg checker: source protocol
cfg_sync_offset_one          cfg      rtl/usher_cfg_store.v                 sync-word check at k = 1 only                        cfg bench: checked enable
cfg_sync_offsets_seven       cfg      rtl/usher_cfg_store.v                 sync-word check at k = 1 .. 7                        cfg bench: checked enable
cfg_sync_no_same_limit       cfg      rtl/usher_cfg_store.v                 no ``d_k > SYNC_ERRS`` term                          cfg bench: checked enable
cfg_sync_no_inverted_limit   cfg      rtl/usher_cfg_store.v                 no ``d_k + k < 32 - SYNC_ERRS`` term                 cfg bench: checked enable
cfg_sync_same_off_by_one     cfg      rtl/usher_cfg_store.v                 ``d_k > SYNC_ERRS`` becomes ``>=``                   cfg bench: checked enable
cfg_sync_inv_off_by_one      cfg      rtl/usher_cfg_store.v                 inverted limit ``32 - SYNC_ERRS - k`` one higher     cfg bench: checked enable
cfg_sync_inv_without_k       cfg      rtl/usher_cfg_store.v                 inverted limit ``31 - SYNC_ERRS`` at every k         cfg bench: checked enable
demod_stage_channel          bind     rtl/usher_issue.v                     scoreboard channel shift ``^ 4'd1``                  pipeline checker: two samples in P1..P7
demod_err_input_not_sticky   bind     rtl/usher_demod.v                     err_input_next without the held term                 pipeline checker: err_input fell
demod_err_overrun_no_cause   bind     rtl/usher_demod.v                     err_overrun_next ``|| bad_channel``                  pipeline checker: err_overrun rose
demod_lock_at_reset          bind     rtl/usher_demod.v                     lock reset value all ones                            pipeline checker: lock
demod_c_write_without_valid  bind     rtl/usher_demod.v                     c_write_enable without ``p7_valid``                  pipeline checker: C written without valid
demod_d_write_without_valid  bind     rtl/usher_demod.v                     d_write_enable without ``p8_valid``                  pipeline checker: D written without valid
demod_c_gate_without_valid   bind     rtl/usher_demod.v                     P6 C bank gate enable without ``p5_valid``           pipeline checker: P6 gate without valid
frm_payload_moves_in_stall   top      rtl/usher_frame_out.v                 m_frm_data ``^ !m_frm_ready``                        pipeline checker: m_frm stable
frm_first_on_last_word       top      rtl/usher_frame_out.v                 m_frm_first ``|| m_frm_last``                        pipeline checker: first inside a frame
frm_sum_ok_on_first_word     top      rtl/usher_frame_out.v                 m_frm_sum_ok ``|| m_frm_first``                      pipeline checker: sum_ok not on last
===========================  =======  ====================================  ===================================================  =======================================

Harnesses: ``issue`` = tb_issue (CHANNELS=8), ``cfg`` = tb_cfg_store, ``bind`` =
tb_ctrl_bind, ``top`` = tb_top on the smoke scenario (the only one here that delivers
frames); ``cfg bench: checked enable`` is tb_cfg_store's comparison of cfg_hold_enable
with its reference verdict. The exact old and new texts are in ``tests/unit/ctrl.mk``;
``make ctrl-planted`` fails if any is missed. Last run of ``make ctrl-planted``: 22 of 22
caught, before the seven ``cfg_sync_`` test bugs and the ``issue_cfg_`` ones were added;
the seven ``cfg_sync_`` ones were then run alone (their result targets in
``tests/unit/ctrl.mk``) and all seven were caught. The whole target has not been run
since.

Known issues
============

* ``unit_issue_reset_ready`` and ``unit_cfg_store_reset_ready`` fail (listed in
  ``tests/known_failures.txt``): ``usher_issue`` and ``usher_cfg_store`` reset their ready
  registers to 0, so s_smp_ready and s_cfg_ready are low in the first cycle after every
  reset edge although the skid and the holding register are empty. The specification
  says so (Errors and reset; Issue stage; Configuration: both readies are low in every
  cycle that follows a clock edge with rst high, and a ready high in the first cycle
  after reset would need a combinational path from rst to an output); the two tests
  expect ready high in that cycle. The other tests do not compare that one cycle.

Not covered here
================

* ``unit_ctrl_bind`` drives random samples, so no channel locks and no frame comes
  out: lock-for-enabled and the m_frm rules are exercised only by the top-level runs.
* No Icarus run checks the bound properties (no bind in Icarus).
* The registered-ready checks are time-based immediate checks, not concurrent SVA.
