Requests that meet
------------------

The unit sections give the outcome wherever two requests can meet on one address, slot or half.
This table collects the cases seen at the ports and registers of the whole block.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - ``COMMIT`` of a chain while samples flow
     - every unit takes the new active values on the clock after the commit, and a sample uses
       the values that its unit section says it samples (CFR per input beat of the stage, the
       actuator when the sample enters its tap line)
   * - counter increment and its clear (``COUNTER_CLEAR``, ``CAP_COUNTER_CLEAR`` or
       ``LOOP_COUNT_CLEAR``) on one clock
     - the clear wins and the increment is lost. The register, capture engine and adaptation
       control sections give the clock of each event and of each clear
   * - ``IRQ_STATUS`` event and write-one-to-clear of the same bit on one clock
     - the set wins and the bit stays set. The register section gives the clocks from the
       event's strobe, the adaptation control section from the control's decision
   * - write to a CFR pulse tap while either CFR stage of the chain is enabled
     - refused with ``pslverr``, nothing written
   * - slot write while the chain is enabled to a slot that is not FREE (a spare reserved as
       TARGET included)
     - refused with ``pslverr``, nothing written
   * - slot write to a FREE slot that a running preload still reads (its beam was remapped)
     - the write waits for the preload's reads and is judged in the clock of its RAM write,
       when the lock has ended, so it is accepted
   * - ``REMAP`` to a spare that the adaptation engine has reserved
     - refused with ``pslverr``, because the spare is TARGET from its reservation on
   * - beam switch on the same clock as a remap or commit of that beam's mapping
     - the switch uses the half already preloaded, and the new mapping is used at the beam's
       next preload
   * - remap while that beam's slot is being preloaded
     - the preload finishes from its latched slot, which stays locked until the preload ends
   * - back-to-back beam commands closer than the preload time
     - the next preload starts once its half is free, and a start sample that has passed by
       then switches late with ``LATE``
   * - chain disabled with commands queued, a preload running or a preload done
     - the queue is emptied, the pending switch and both preloaded halves are forgotten, a
       running preload is abandoned and its lock released, ``s_axis_beam_tready`` stays low
       until the enable, and the chain returns to TX off with no active half
   * - ``m_axis_dac`` stall before a capture's trigger beat is accepted
     - the observation window follows the later handshake of the trigger beat, and the capture
       completes
   * - ``m_axis_dac`` stall inside a capture's DAC window
     - the capture is rejected with code 7 (DAC miss)
   * - ``CAP_RELEASE`` of a capture slot that the adaptation engine is measuring
     - no effect, the slot stays COMPLETE
   * - capture buffer read through APB and a read of the adaptation engine on one clock
     - the APB read is served first, and the engine's request waits
   * - two APB accesses
     - APB has one access in flight, so accesses complete in order
