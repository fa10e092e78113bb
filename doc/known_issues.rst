Known issues
============

Failing tests, missed targets and features not yet built, a line and a reason
each. A test listed here as failing is still run by ``make test`` and its
result is printed, but it does not fail the run.

.. list-table::
   :header-rows: 1

   * - Item
     - Kind
     - Reason
