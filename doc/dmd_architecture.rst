Demodulator microarchitecture
=============================

The demodulator is a block of its own beside the engine. Its top,
``wfec_dmd_top``, has one APB slave, one AXI4 master, the sample port and a
level interrupt. Types, sizes and field positions are in ``wfec_dmd_pkg``.
Per-channel arrays are indexed by channel number. Every unit has ``i_clk`` and
``i_rst_n``.

Units
-----

========================  =====================================================
unit                      job
========================  =====================================================
``wfec_dmd_ddc``          NCO, mixer, four-stage CIC and gain for each channel,
                          per-channel load figure, arbiter into the filter
``wfec_dmd_mf``           shared 32-tap symmetric matched filter, per-channel
                          delay lines, four coefficient sets
``wfec_dmd_sbuf``         per-channel circular sample buffers, held region,
                          overrun detection, two read ports
``wfec_dmd_acq``          UW search, CFAR detection and burst estimates,
                          earliest deadline first
``wfec_dmd_trk``          arming, word prefetch, interpolator and Gardner loop
                          per channel
``wfec_dmd_car``          symbol store, UW and pilot phase estimates, fit and
                          derotation
``wfec_dmd_demap``        LLRs, packing, output buffer, LLR write requests
``wfec_dmd_dma``          AXI4 master for descriptor reads, LLR writes and
                          report writes
``wfec_dmd_ctrl``         registers, descriptors, dispatch, burst state,
                          reports, errors, interrupt
========================  =====================================================

Connections between units
-------------------------

Signals are named from the side that drives them. A ``valid`` without a
``ready`` cannot be refused. Per-channel pulses (``start``, ``stop``) come from
the controller.

Sample path
~~~~~~~~~~~

================================  ===========  ========================================
signal                            from, to     meaning
================================  ===========  ========================================
``ch_enable[CHANNELS]``           ctrl, all    channel enabled; a rising edge restarts
                                               the channel's front end and buffer
``ch_r[CHANNELS][R_W]``           ctrl, ddc    decimation R
``ch_gain[CHANNELS][GAIN_W]``     ctrl, ddc    gain register
``ch_nco[CHANNELS][NCO_W]``       ctrl, ddc    NCO frequency word
``ch_cset[CHANNELS][CSET_W]``     ctrl, mf     coefficient set
``coef[COEF_SETS][MF_COEFS]``     ctrl, mf     coefficients, ``COEF_W`` bits each
``ch_load[CHANNELS][LOAD_W]``     ddc, ctrl    the channel's load figure for the
                                               load rule
``ddc_valid``, ``ddc_smp``        ddc, mf      one ``dmd_smp_t`` a cycle at most
``mf_valid``, ``mf_smp``          mf, sbuf     one ``dmd_mf_smp_t`` every two cycles
                                               at most, ``err`` marks a sample whose
                                               delay line had a parity error
================================  ===========  ========================================

Sample buffer
~~~~~~~~~~~~~

A buffer word holds ``SBUF_GROUP`` consecutive samples of one channel. Sample
index ``n`` of a channel (counted from zero at its enable) lies in word
``n / SBUF_GROUP`` of the channel's ring, at lane ``n mod SBUF_GROUP``.

================================  ===========  ========================================
signal                            from, to     meaning
================================  ===========  ========================================
``wr_idx[CHANNELS][SIDX_W]``      sbuf, all    samples of the channel that can be
                                               read, always a multiple of
                                               ``SBUF_GROUP``
``hold_valid[CHANNELS]``,         trk, sbuf    the channel holds samples from
``hold_idx[CHANNELS][SIDX_W]``                 ``hold_idx`` on
``overrun[CHANNELS]``             sbuf, ctrl   pulse: a write overwrote a held sample
``acq_rd_valid``, ``acq_rd``,     acq, sbuf    read request (``dmd_sbuf_rd_t``, the
``acq_rd_ready``                               index of the word's first sample)
``acq_rdata_valid``,              sbuf, acq    ``dmd_sbuf_word_t`` in request order
``acq_rdata``
``trk_rd_*``, ``trk_rdata_*``     trk, sbuf    second read port, the same form
================================  ===========  ========================================

Burst flow
~~~~~~~~~~

================================  ===========  ========================================
signal                            from, to     meaning
================================  ===========  ========================================
``arm[CHANNELS]``, ``burst``      ctrl, trk    pending burst of a channel
                                               (``dmd_burst_t``)
``active[CHANNELS]``              ctrl, all    the channel's active burst
                                               (``dmd_burst_t``), held from ``armed``
                                               to its report
``llr_gain[CHANNELS][GAIN_W]``    ctrl, demap  the active burst's LLR gain, fixed or
                                               from ``acq_done``
``armed[CHANNELS]``               trk, ctrl    pulse: the burst is active and its
                                               span start is held
``late[CHANNELS]``                trk, ctrl    pulse: the span start had left the
                                               buffer at arming
``acq_req[CHANNELS]``,            trk, acq     the channel's span is in the buffer
``acq_burst[CHANNELS]``                        and waits for acquisition
``acq_taken[CHANNELS]``           acq, trk     pulse: acquisition started
``acq_done``, ``acq_ch``,         acq, all     ``dmd_acq_result_t`` of one burst
``acq_result``
``trk_valid``, ``trk_sym``        trk, car     one ``dmd_sym_t`` a cycle at most, in
                                               burst order per channel (UW, then data
                                               and pilots)
``car_space[CHANNELS]``           car, trk     the channel may send one more symbol
``trk_rate[CHANNELS][16]``        trk, ctrl    loop rate at the burst's last symbol
``car_valid``, ``car_sym``        car, demap   one ``dmd_dsym_t``, data symbols only
``demap_space``                   demap, car   the demapper takes a symbol
``stop[CHANNELS]``                ctrl, all    end the channel's active burst now
``dmap_req_*``, ``dmap_beat_*``   demap, dma   LLR write requests and beats
``wr_resp_valid``, ``wr_resp``    dma, ctrl    ``dmd_wr_resp_t`` of each LLR request
================================  ===========  ========================================

Parity injection
~~~~~~~~~~~~~~~~

Each unit with a parity-protected store takes ``inject_arm`` (its group is
selected in ``ERR_INJECT``) and returns ``inject_taken`` for the cycle whose
write took the injection. The controller then clears ``ERR_INJECT``.
