Verification
============

The block is verified by the top-level cocotb tests against the reference model, by unit testbenches for the
read DMA, the lane and the array, by bound checkers that run in every simulation, and by SymbiYosys proofs of the
job-tag and pin bookkeeping. The proofs cover what random traffic reaches least often: a tag or a pin lost
or counted twice, and a profile copy changed while a job holds it.

Formal proofs
-------------

Each proof is a harness module in ``dv/formal`` that instantiates one unit with two engines, drives its
inputs freely except where an interface rule below constrains them, and states the properties as immediate
assertions. Each harness also has cover statements that must be reached from reset (a commit swap and a pin
during a commit, a watched tag released with and without a pin and then issued again, a release after an
entry write and after a squash), which shows that the assumptions leave the properties something to check.
``make formal`` runs the proof and the cover task of each harness in turn and fails when any of them fails,
errors, stays undecided, leaves a cover unreached or passes its time limit of 300 s. It takes about a
minute. The runs are kept in ``build/formal``.

.. list-table::
   :header-rows: 1
   :widths: 16 14 46 24

   * - proof
     - unit
     - properties
     - method
   * - ``cln_prof_pins``
     - ``cln_prof``
     - The pin count of every slot and copy equals the pins taken minus the pins released and never exceeds
       32, so it never drops below zero or wraps. While a commit is in progress, its copy is the shadow of
       its slot and holds no pin, no pin lands on it, and the swap happens only with the shadow unpinned.
     - ``abc pdr``, unbounded
   * - ``cln_disp_tags``
     - ``cln_disp``
     - A tag is issued only while it is free. It leaves the dispatcher exactly once per issue, either bound
       to an engine or as a dispatcher completion, and its busy bit is set from issue to release. It pins
       at most once, at its binding. The unpin follows the release of a pinned tag by one cycle and names
       the slot and copy that the tag pinned. A tag that never pinned releases no pin, and every unpin
       follows a release.
     - k-induction (``smtbmc bitwuzla``, depth 3), unbounded
   * - ``cln_wr_tags``
     - ``cln_wr``
     - A tag taken in as an engine result or a dispatcher completion gets exactly one completion entry
       write or one squash release, never both and never two. It is released exactly once, after that
       write or squash, and never without an intake.
     - k-induction (``smtbmc bitwuzla``, depth 3), unbounded

The tag properties are stated for one watched tag, an unconstrained constant, so they hold for every tag.
The k-induction harnesses also assert where the watched tag can be (the descriptor read queue, the check
stage, the job and failed-descriptor queues, the writer stages, the write response queue and the release
register) and the pointer and count relations of those queues. These strengthening assertions are proved
together with the properties.

The engines are not part of any proof. Their port rules enter as assumptions of the writer proof. The
dispatcher and writer proofs assume each other's behaviour at their shared ports, and each proves what the
other assumes, so together they cover the tag from issue to release.

Assumptions
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - proof
     - assumption
   * - every proof
     - One reset at the start. Inputs not listed here are free in every cycle.
   * - ``cln_prof_pins``
     - An unpin names a copy that holds a pin. A copy holds at most 32 pins, one per job tag. The image
       checks are cut, so a finished commit may swap or not regardless of the image.
   * - ``cln_disp_tags``
     - The read DMA answers every accepted descriptor request with two beats, the second marked last, in
       request order, and offers a beat only while the dispatcher is ready. The writer releases a tag only
       after the dispatcher has handed it out, once per hand-out. The profile store is free, so the active
       copy and the generations may change in any cycle.
   * - ``cln_wr_tags``
     - Engine results and dispatcher completions hold valid and tag until taken. A tag is offered by at
       most one source at a time and is not offered again until the writer has released it, which follows
       from the engine rule (one result per binding, only for tags bound to that engine) and the dispatcher
       proof. A write response comes only for a write whose address and data were accepted, and holds
       BRESP until it is taken. The tag table contents and the abort and squash marks are free.

Bound checkers
--------------

Every property of the proofs is also a concurrent assertion that runs in the top-level simulation.
``cln_tag_checker`` is bound to ``cln_top`` and follows the life and pin of all 32 tags across the
dispatcher, the engines and the writer. ``cln_prof_checker`` holds the pin-count model and the commit rules.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - checker
     - assertions
   * - ``cln_prof_checker``
     - ``pin_conservation``, ``pin_one_per_tag``, ``no_underflow``, ``no_overflow``,
       ``commit_into_shadow``, ``shadow_unpinned``, ``swap_unpinned``, ``pin_not_shadow``
   * - ``cln_tag_checker``
     - ``issue_free``, ``bind_fetched``, ``cpl_fetched``, ``result_bound``, ``write_once``,
       ``release_ended``, ``busy_while_live``, ``unpin_pinned``, ``no_unpin_unpinned``,
       ``pin_with_binding``, ``unpin_after_release``
