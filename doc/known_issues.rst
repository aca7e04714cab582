Known issues
============

This list holds every test that fails, every target that is missed or not yet measured, and every feature that is not built yet, each with its reason. Work can land with entries here, but a release has none of the missing features and no known data corruption or hang.

Features not built yet
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and effect
   * - Stop, geometry change and restart
     - The epoch rules of the processing specification (Stop, geometry change and restart) are not in the RTL. A run of ``CTRL.run`` = 0 or a change of width or height does not flush the last frames, and tracks are linked across a geometry change. The cases ``geometry_change`` and ``run_stop_restart`` fail for this reason.
   * - Skipped linking and late drops of a reopened slot
     - A linking whose frames were overwritten under long host back-pressure is not skipped, and a reopened slot does not count its unreported particles as late drops.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``geometry_change``
     - Stop path not built (above).
   * - ``run_stop_restart``
     - Stop path not built (above).

Specification limits
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - NEW records leave three frames behind the sensor
     - A birth needs frames k, k+1 and k+2, so the NEW record of frame k leaves in the batch of frame k+1. The requirement asks for records two frames behind the sensor. TRK and END records meet it.
   * - Peak FIFO drops depend on timing
     - The reference model assumes no FIFO drop. A case that drops peaks at the FIFO can only be checked by its accounting.

Targets not yet measured
------------------------

Linking time, link correctness, fit precision and fit accuracy have no figure measured on the RTL yet.
