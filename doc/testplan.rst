Test plan cover points
======================

The cover points of the test plan sit in one checker, ``hfh_top_cover``,
which is bound into ``hfh_top`` and reads only the top-level ports and the
nets that join the units (counter events, the pick and commit handshakes,
the valid-bit check of the playout, the play positions, the table
selects and the free page count). The top-level testbenches build it in, and
``make coverage`` fails unless every point below is hit at least once over
the whole run. An unhit point is listed by name.

We walk both Ethernet streams in the checker from the eCPRI common headers
alone, so the frame points describe the frames as they cross the ports. A
received frame counts only when the parser would keep it: destination MAC
and EtherType match, the data field is within ``MAX_DATA_FIELD`` and
``tuser`` is clear on ``tlast``. The late and early points judge a message
when its header arrives, against the play position P of its port in that
cycle. The early outcome is exact only outside the band that runs from the
early limit measured from P - 3 to the one measured from P, widened by one
BF on each side, so the two early points take the message slots just outside
that band. Traffic on a port means a pick (uplink) or a commit (downlink) for
that port within the last 16 BFs.

.. list-table::
   :header-rows: 1

   * - Cover point
     - What it shows
     - Tests meant to hit it
   * - ``cp_ul_min_frame``
     - an uplink frame whose data field is padded to 46 octets
     - ``ul_min_frames``
   * - ``cp_ul_frame_64_msgs``
     - an uplink frame of 64 messages
     - ``ul_concat_messages``, ``ul_pick_rate``
   * - ``cp_ul_jumbo_frame``
     - an uplink data field over 1,500 octets
     - ``ul_flows64``
   * - ``cp_ul_tready_mid_frame``
     - ``mac_hfh_tx_tready`` low between the first beat and ``tlast``
     - ``ul_backpressure_random``, ``ul_backpressure_bursts``
   * - ``cp_ul_deadline``
     - a message sent after its deadline counts ``DEADLINE``
     - ``ul_overrun``
   * - ``cp_ul_dropped``
     - a due message dropped and counted ``DROPPED``
     - ``ul_discontinuity``, ``ul_overrun``
   * - ``cp_ul_ring_overrun``
     - a BF discarded because its ring slot is protected, ``PORTn_UL_OVERRUN``
     - ``ul_overrun``
   * - ``cp_ul_table_switch_traffic``
     - a port flips to the new uplink table copy while its flows are picked
     - ``ul_table_switch``
   * - ``cp_ul_rfn_wrap``
     - a receive port that has decoded radio frame 4,095 wraps Z from 149 to 0
       and predicts radio frame 0 while its flows are picked
     - ``ul_rfn_wrap_frame``
   * - ``cp_dl_chain_overrun_mid``
     - a kept frame whose payload sizes run past its end at the second
       message or later
     - ``dl_chain_overrun``
   * - ``cp_dl_frame_64_msgs``
     - a kept frame of exactly 64 messages
     - ``dl_small_messages``
   * - ``cp_dl_excess_msgs``
     - a kept frame of more than 64 messages
     - ``dl_excess``
   * - ``cp_dl_jumbo_frame``
     - a kept downlink data field over 1,500 octets
     - ``dl_jumbo``
   * - ``cp_dl_late_by_one``
     - a message whose first BF is P - 1
     - ``dl_late_early``, ``dl_tlast_sweep``
   * - ``cp_dl_at_early_limit``
     - the last message slot before the band, which must be accepted
     - ``dl_early_limit_n1``, ``dl_early_limit_n8``
   * - ``cp_dl_past_early_limit``
     - the first message slot after the band, which must count ``EARLY``
     - ``dl_late_early``, ``dl_early_limit_n1``, ``dl_early_limit_n8``
   * - ``cp_dl_duplicate``
     - a message counted ``DUPLICATE``, at the check or at commit
     - ``dl_duplicate``
   * - ``cp_dl_window_restart``
     - a flow accepts a message after three window failures in a row, as the
       sequence window restart does
     - ``dl_seq_gap``
   * - ``cp_dl_lost``
     - the playout begins a message without its valid bit and counts ``LOST``
     - ``dl_reorder``, ``dl_pool_exhaustion``
   * - ``cp_dl_renumber_lost``
     - committed messages discarded by a renumbering count ``LOST``
     - ``dl_tx_offset``, ``dl_resync``
   * - ``cp_dl_pool_empty_burst``
     - no free downlink page while frames arrive
     - ``dl_pool_exhaustion``
   * - ``cp_dl_commit_late``
     - a commit rechecked late against the playout
     - ``dl_tlast_sweep``
   * - ``cp_dl_commit_meets_playout``
     - a commit and the playout check of the same flow and slot in the same
       cycle
     - ``dl_tlast_sweep``
   * - ``cp_dl_table_switch_traffic``
     - a port flips to the new downlink table copy while it has commits
     - none yet
   * - ``cp_dl_rfn_wrap``
     - a transmit port wraps Z from 149 to 0 and the radio frame number from
       4,095 to 0 while it has commits
     - ``dl_z_wrap``
   * - ``cp_timing_resync``
     - a radio frame pulse off schedule counts ``TIMING_RESYNC``
     - ``dl_resync``
   * - ``cp_port0_sync_loss``
     - a fall of sync on port 0 counts ``PORT0_SYNC_LOSS``
     - ``ul_random``
   * - ``cp_port1_sync_loss``
     - as above, port 1
     - ``ul_overrun``, ``ul_random``
   * - ``cp_port2_sync_loss``
     - as above, port 2
     - ``ul_port2_faults``, ``ul_random``
   * - ``cp_port3_sync_loss``
     - as above, port 3
     - ``ul_port3_faults``, ``ul_random``
   * - ``cp_port0_discontinuity``
     - an X or Z jump on port 0 counts ``PORT0_SEQUENCE``
     - ``ul_discontinuity``, ``ul_random``
   * - ``cp_port1_discontinuity``
     - as above, port 1
     - ``ul_random``
   * - ``cp_port2_discontinuity``
     - as above, port 2
     - ``ul_port2_faults``, ``ul_rst_n``, ``ul_random``
   * - ``cp_port3_discontinuity``
     - as above, port 3
     - ``ul_port3_faults``, ``ul_random``
   * - ``cp_rst_n_traffic``
     - ``rst_n`` falls while a CPRI or Ethernet input carries data
     - ``ul_rst_n``, ``dl_rst_n``
   * - ``cp_rst_n_first_access``
     - an APB access in the first cycle after ``rst_n`` rises
     - ``ul_rst_n``
   * - ``cp_ul_reset_mid_frame``
     - ``CTRL.UL_RESET`` set while an uplink frame is on the stream
     - ``ul_reset``
   * - ``cp_ul_reset_first_access``
     - a CPRI beat or an APB access in the first cycle after
       ``CTRL.UL_RESET`` is cleared
     - ``ul_reset``
   * - ``cp_dl_reset_mid_frame``
     - ``CTRL.DL_RESET`` set while a downlink frame is on the stream
     - ``dl_dl_reset``
   * - ``cp_dl_reset_first_access``
     - ``mac_hfh_rx_tvalid`` or an APB access in the first cycle after
       ``CTRL.DL_RESET`` is cleared
     - ``dl_dl_reset``
   * - ``cp_cw_ul_concat``
     - an uplink frame with a control-word message behind an IQ message
     - ``cw_ul_concat``
   * - ``cp_cw_ul_full_word``
     - an uplink control-word message of 1,008 data bytes (every subchannel
       at Tcw = 128)
     - ``cw_ul_option8``, ``cw_design_review``
   * - ``cp_cw_ul_dropped``
     - a ``CWn_DROPPED`` event on any port
     - ``cw_ul_faults``, ``cw_design_review``
   * - ``cp_cw_dl_accepted``
     - a ``CWn_ACCEPTED`` event on any port
     - ``cw_dl_insert``, ``cw_dl_checks``
   * - ``cp_cw_dl_late``
     - a ``CWn_LATE`` event on any port
     - ``cw_dl_checks``, ``cw_counters``
   * - ``cp_cw_dl_early``
     - a ``CWn_EARLY`` event on any port
     - ``cw_dl_checks``
   * - ``cp_cw_dl_duplicate``
     - a ``CWn_DUPLICATE`` event on any port
     - ``cw_dl_checks``
   * - ``cp_cw_dl_format``
     - a ``CWn_FORMAT`` event on any port
     - ``cw_dl_checks``
   * - ``cp_cw_dl_lost``
     - a ``CWn_LOST`` event on any port
     - ``cw_dl_insert``, ``cw_dl_checks``
