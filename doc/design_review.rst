Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and again later from the plan alone. Each row
below is a case that failed on the plan, the fix that the design now carries,
and the test or run that covers it. A test named here is a target of
``make test`` unless the row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Slot 3 runs direction 3 in period P and direction 19 in P+1. The last
       8 bins of P use all 8 subbands of direction 3 while the first bin of
       P+1 needs direction 19, so one weight register set corrupts a period.
     - high
     - bw_beam loads a staging set during the period, and the active set
       takes it on the start marker.
     - ``test-beam`` (a swap and a direction change on one boundary), ``test-top-corner-swap_root``
   * - R2
     - The window start changes from 0 to 2,048 at P+1. A setting latched at
       the unit input is already P+1's when P's window is cut. Later FFT
       stages and the last excision decisions have the same hazard.
     - high
     - Every stage reads its setting by tag when the period's start marker
       reaches that stage.
     - ``test-fft`` (scaling change between frames), ``test-ifft`` (window change between frames)
   * - R3
     - The ZC prime length changes at P while P-1 and P-2 are still in
       bw_zc. A reciprocal computed at commit reduces them with the wrong
       modulus.
     - medium
     - The reciprocal is computed when the length is written, the commit
       waits for it, and it travels in the period entry.
     - ``test-zc`` (parameter change on every back-to-back period, the reciprocal of every length), ``test-csr`` (commit waits for the reciprocal)
   * - R4
     - Lane 5 breaches in P-1 and P. The verdict on P arrives after P+1 has
       opened, so P+1 runs unmasked.
     - medium
     - bw_ingress writes the new period's mask within a fixed bound, and no
       unit reads it before the period's first bin leaves bw_fft.
     - ``test-ingress`` (mask post clock compared with the model), the bw_framer checker (no post after the class report)
   * - R5
     - The path ring has room for one record and 8 records arrive on
       consecutive clocks. With only an OKAY-driven write pointer all 8 are
       admitted and overwrite unread records.
     - high
     - Each channel admits against its own admit pointer. The host-visible
       write pointer still moves on OKAY.
     - ``test-dma`` (full ring), ``make formal`` (record atomicity, unbounded by k-induction)
   * - R6
     - A trigger 12 clocks late with tolerance 8 cancels the period and
       relocks off phase. The restart damages P-1, which is still flushing,
       but the relock was not a slip.
     - high
     - A relock is a slip, and a slip invalidates the earlier periods whose
       bins have not all left bw_fft.
     - ``test-framer`` (missing trigger, then relock)
   * - R7
     - Two triggers within tolerance of one wrap stamp one period, or a burst
       of slips opens more periods than the table holds.
     - medium
     - Only the first trigger of a wrap is on time. With the table full a
       trigger is counted invalid and opens nothing.
     - ``test-framer`` (two early triggers, table full)
   * - R8
     - With a window start of 3,072 at N = 4,096 the host sets N = 1,024, so
       no window bin ever passes.
     - medium
     - N is writable only while disabled with the period table empty, and
       the window rule is checked again on that write.
     - ``test-csr`` (``FFT_SIZE`` writes while locked and with a bad window)
   * - R9
     - A tone midway between two bins leaves 2.5% of its power outside the
       16 strongest bins, 4 dB above the signal for a tone 20 dB above it.
     - high
     - bw_ingress cancels one tone per lane ahead of the FFT, and excision
       removes what remains.
     - ``test-ingress`` (half-bin tone suppressed by more than 30 dB), ``test-top-tone``
   * - R10
     - A 16-bit IFFT that rounds at all 12 stages reaches 44.8 dB CIR
       accuracy at best against the 45 dB target.
     - high
     - bw_ifft carries guard bits and rounds once at the window. The ZC
       output uses full scale with a fine amplitude register.
     - ``test-ifft`` (SNR against float64), ``test-top-accuracy-4k``
   * - R11
     - Draining one direction from a single-port bank while clearing it
       moves one beat per 2 clocks, so a drain pauses 4 periods.
     - medium
     - Lazy clear with an empty bit per bank and direction. The drain reads
       one word per clock into FIFOs that read and write in the same clock.
     - ``test-pdap`` (``pdap_budget``: 8,256 beats in 8,256 clocks), ``test-top-drain-4k``
   * - R12
     - At N = 1,024 and 2,048 the 264 KB drain can't cross a 256-bit port in
       two periods.
     - medium
     - The two-period figure is read at N = 4,096. The cost at the smaller
       sizes is measured and listed as a known limitation.
     - ``test-top-drain-1k`` and ``test-top-drain-2k`` measure the cost (9 and 4 paused periods), listed as a known limitation
   * - R13
     - A slip at sample 2,000 of period C invalidates period A, whose window
       is already in the PDAP, because A's IFFT frame has not drained.
     - high
     - A slip invalidates the new period, the cut period and only the
       earlier periods whose bins have not all left bw_fft. Each stage
       restarts when the marker reaches it.
     - ``test-framer`` (slip marking)
   * - R14
     - A tone at bin 100.5 alternates its strongest zeroed bin between 100
       and 101, so the canceller never starts, and a half-bin error reads as
       an ambiguous drift of pi.
     - high
     - Adjacent strongest bins in consecutive periods count as one tone, and
       the drift is measured between half-period correlations.
     - ``test-ingress`` (alternating strongest bins, convergence to the half bin)
   * - R15
     - A tone at 30 degrees on the array makes the 16 lane amplitudes sum to
       zero, so a loop driven by the summed amplitude steers at random.
     - high
     - The drift is the angle of the sum over lanes of each new amplitude
       times the conjugate of the previous one. Release uses summed lane
       powers.
     - ``test-ingress`` (tone at 30 degrees on a half-wavelength array)
   * - R16
     - A bouncing trigger makes two 20-sample periods, whose variance reads
       below the stuck-lane floor, so all 16 lanes are masked.
     - high
     - Cut-short and cancelled periods leave the lane health history
       unchanged. A period with every lane masked is invalid.
     - ``test-ingress`` (bouncing trigger), ``test-framer`` (every lane masked)
   * - R17
     - A dropout over half of period P halves P's tone estimate, so the
       valid period P+1 is cancelled with the wrong amplitude.
     - medium
     - A lane with a dropout or saturated code keeps its last good estimate
       for that period, and the frequency update is skipped.
     - ``test-ingress`` (dropout period during lock)
   * - R18
     - Two early triggers before one wrap. The second is a slip, so the
       first one's period never opens and the class counts fall one short of
       the trigger count.
     - medium
     - A slip that replaces a wrap with a pending on-time trigger counts
       that trigger as one invalid period at once.
     - ``test-framer`` (two early triggers before one wrap)
   * - R19
     - The excision latency grows from 19 to 23 clocks while the Zadoff-Chu
       reference keeps a lead of 26 clocks from the excision input. Every
       bin then meets the reference of the bin four arrival positions later,
       and the last four bins of a period take the next period's settings.
     - high
     - bw_top sets the lead to the sum of the excision and beamforming
       latencies, and the bw_zc checker asserts that the early sideband
       equals the beam sideband exactly that many clocks later.
     - ``test-zc`` (leads of 26 and 29), every top-level test (lead
       assertion), ``test-top-corner-swap_root``
   * - R20
     - A commit that changes the saturation limit lands during period P+1,
       while P's breach test has not run yet. P is judged with the new limit,
       so a clipping lane is masked one period early.
     - medium
     - bw_ingress holds a copy of its settings per period, and the end of
       period work uses the copy of the period's last clock.
     - ``test-ingress`` (settings written mid-period, at the end and just
       after), ``test-top-corner-ingress_commit``
   * - R21
     - A slip cuts a window that a snapshot was taken for, and the snapshot
       is written zero-padded with nothing that marks it.
     - low
     - The snapshot header carries a short bit, and a snapshot's bursts wait
       until its window ends. In the block a cut window always belongs to a
       period that the slip made invalid before its first window bin, so no
       snapshot of it is taken. Holding the bursts delays the first path
       record after a window by at most one burst queue of snapshot beats,
       which the record latency budget absorbs.
     - ``test-dma`` (cut window), ``test-top-corner-snapshot_slip``

Coherent averaging
------------------

The plan of coherent averaging with carrier-offset tracking was reviewed in
the same way before its design work.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - A window value (30,000, 30,000) is turned onto the real axis as
       (42,426, 0). At K = 256 the sum reaches 10,861,056, past the 24-bit
       range, wraps, and is drained as -23,110 instead of a saturated
       +32,767. The phase detector then multiplies by the wrapped sum and
       throws the tracker off.
     - high
     - The rotated value keeps 17 bits and the accumulators 25 bits. Only
       the drain's rounding saturates, and the header counts the bins that
       it limited.
     - ``test-top-coh-c1_k256`` (a path at 45 degrees turned onto the axis
       for 256 observations). The beams saturate before a valid period's
       window passes about 31,000 in magnitude, so at the top level the
       sums reach 7.9 million and stay inside 24 bits.
   * - C2
     - N = 1,024, one-step schedule, k = 2. Period p completes 16 blocks and
       a commit of k = 6 applies at p+1. The drain of 2,064 beats runs after
       the commit, so every record is shifted by 6 and its header says k = 6.
     - high
     - Each direction latches k at its block's first observation and uses it
       for the block's end, the drain's shift and the header.
     - ``test-top-coh-c2_commit_k``
   * - C3
     - An epoch drain meets a block end at N = 4,096, K = 4. Behind 8,256
       drain beats the coherent records leave about 10,700 clocks after the
       window, past a two-period latency. At w0 = 3,072 the window alone
       ends two periods after the last sample, so two periods can't hold.
     - medium
     - The latency target is three periods after the last observation's
       last sample, without an epoch drain. The PDAP drain keeps its
       priority for its two-period bound, and the observations skipped when
       both meet are measured.
     - ``test-top-coh-c3_epoch_drain``, ``test-top-coh-latency-4k``
   * - C4
     - A coherent record is admitted and its second burst gets SLVERR.
       Channel 3 stops, the later bursts never issue, and the record is
       neither written, dropped, aborted nor open, so the block counts don't
       balance. The same holds for admitted records still in the FIFO.
     - medium
     - Channel 3 counts every admitted record that will not complete with
       OKAY as dropped, at the stop or at the end of a restart.
     - ``test-top-coh-c4_slverr``, ``test-top-coh-restart``
   * - C5
     - Tracking mode at K = 1. Every observation starts a new block, so no
       bin meets an earlier observation, the tracker never updates, and lock
       can be neither reached nor lost. With a one-step schedule the period
       after every block end is dead for the same reason.
     - medium
     - Each direction has a reference bit, and the bank word is read at
       every observation of a direction that has one, so a block's first
       observation is compared with the previous block's final sum. Abort
       and reset clear the bit.
     - ``test-top-coh-c5-k1`` (lock from a zero seed at K = 1)

Covariance estimation and adaptive nulling
------------------------------------------

The plan of covariance estimation with adaptive nulling was reviewed in the
same way before its design work.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - Set 5 is solved against bank A and applied, with hold on. The host
       swaps to B, rewrites A once it is free and swaps back. Every period
       again has bank A and the old lane mask, so set 5, adapted from A's old
       contents, is applied and the beams point where the old codebook
       pointed.
     - high
     - A swap or a lane mask change discards the applied set, a waiting set
       and the set being solved, whether or not a period opens, and the
       solver stops reading the bank that was left in the next clock. The
       periods use quiescent weights until the next round is solved.
     - ``test-top-covar-n1-swap``
   * - N2
     - A set used by the second period start after its round's last
       training period p is out of reach. The bins of p leave bw_excise at
       about (p+2)N, and solving one subband at a time, 1,024 clocks each,
       takes 2N more at N = 4,096. At N = 1,024 the one-subband solver also
       needs all 1,024 codebook reads of a period, which the loader shares.
     - high
     - The solver solves a round at once, interleaving the subbands, reads
       each codebook word once per round in the clocks that the loads leave
       free, and reports the set 7,000 clocks after the handover. The target
       is a set used from period p + 5 at N = 4,096.
     - ``test-top-covar-latency-4k`` (set used by p + 5), ``test-top-covar-solve-1k`` (solve time at m = 0),
       ``test-null-schedule`` and ``test-null-port_storm`` (every codebook read and set write against
       the schedule, with the port taken by the loads)
   * - N3
     - MVDR keeps the response of the quiescent beam, so a beam whose main
       lobe holds the interferer passes it, and a path two codebook steps
       from the interferer lies inside that main lobe and changes by 2 dB in
       its neighbouring beam. The floor and path targets can't hold there.
     - high
     - The targets apply to an interferer outside the strongest path's main
       lobe and to the floors of beams whose main lobe holds no interferer.
     - ``test-top-covar-n3-mainlobe``
   * - N4
     - N = 1,024, four-step schedule, coherent averaging at K = 1 and an
       epoch drain. The PDAP drain and the coherent records, which both wait
       and rank higher, always have a burst ready, so channel 4 is never
       served, and with two rounds of estimates a waiting record is
       overwritten or must be dropped against its rule.
     - high
     - Covariance records rank second, after path records. A record enters
       a FIFO of two records whole at its block's completion, or is dropped
       whole and counted when the FIFO or the ring has no room.
     - ``test-top-covar-n4-drain-1k``
   * - N5
     - Guard-bin training. The guard bins are the complement of one
       contiguous Zadoff-Chu placement, so at N = 4,096 with 3,299 bins
       occupied they fall in subbands 3 and 4 only. The other six subbands
       get all-zero estimates, fall back to quiescent weights, and the
       interferer passes through three quarters of the band.
     - medium
     - Guard training is dropped. Every period trains, or only quiet
       periods, which the host marks while its transmitter is silent and
       which are kept out of the profile and counted as invalid. The
       self-cancellation of a strong off-grid path with every period
       training is measured and stated.
     - ``test-top-covar-quiet-4k``
