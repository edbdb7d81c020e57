Adaptation jobs
---------------

The adaptation control (``lbg_adapt_ctrl``) is not built yet. Until it is, the engine measures
every completed capture and leaves it to firmware, as the engine section says. This section fixes
the rules that the control will follow, so the units it joins are built to them and the tests of
the test plan can be written against them.

State
~~~~~

The control keeps, per chain and beam, a state (IDLE, COLLECTING, SOLVING or TRIAL), the
predecessor slot of a beam on trial, and the reference quality, which is the quality of the
latest capture of the beam's accepted set. At most one iteration is open in the engine, and it
belongs to one chain and beam.

Jobs
~~~~

A job starts when the engine takes a capture from the head of the completion queue. Its steps run
in this order, and a step that ends the job skips the rest.

1. A capture whose generation is not the beam's current generation is discarded and counted,
   because it measured a set that is no longer in the table.
2. While an iteration is open, a capture of any other chain or beam is discarded and counted,
   before any state changes. A capture can be queued before the iteration that it would join
   was opened, so the check made when the capture was requested is not enough.
3. A capture whose reference energy is under the programmed floor is rejected as low power and
   counted.
4. A capture that would open an iteration needs a spare. The control sends Reserve to the
   chain's beam store, which moves the lowest FREE unlocked slot to TARGET in the same clock, so
   no firmware remap or window write can reach it from then on. When no slot is FREE the capture
   is declined and counted before any alignment work. A beam that is accepted on trial frees its
   predecessor, and that slot becomes the reservation of the iteration that the capture opens.
5. Alignment, the observation model and the quality monitor run. A capture of a beam on TRIAL
   is judged against the reference quality of the predecessor. The set is accepted when the
   NMSE improves by at least the programmed margin and the adjacent-channel power does not grow
   by more than its tolerance, and acceptance frees the predecessor. Otherwise the beam rolls
   back, the rollback flag is raised and the capture is not used.
6. A used capture stores its quality as the beam's reference and is accumulated.
7. After the programmed number of captures (1 to 4, all of one beam) the solver runs. When it
   succeeds the compiler fills the TARGET slot and the store maps the beam to it in one clock,
   advancing the generation and marking the old slot HELD, so the beam is on TRIAL. When the
   pivot check fails the job ends, the reservation is freed, the flag is raised and the table is
   left as it was.

The capture slot is released when its job ends.

Timers
~~~~~~

An open iteration that receives no capture within its programmed time is dropped with its sums
and its reservation, and flagged. A trial that is not evaluated within its programmed time is
rolled back and flagged. Neither timer may expire inside the job that would decide its beam: the
trial timer stops counting when a capture of that trial is taken by the engine and resumes only
if the job ends without judging the trial, and the iteration timer stops while a job of the
iteration runs. So a trial is never rolled back while its own capture is being judged, and an
accepted set never frees a predecessor that a timeout has mapped again.

Abort, chain disable and firmware commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Abort ends the open iteration and the running job, rolls back every trial, frees every TARGET
slot and the capture slots, and leaves the datapath running. Disabling a chain does the same for
the work of that chain before any of its slots becomes writable from the window. Firmware may
force accept or rollback of a beam on trial only while no job is in flight, and may remap only an
IDLE beam outside the open iteration to a FREE slot. Every other remap or force is refused with
``pslverr``.
