Shehnai-TM documentation
========================

* `Interface specification <interface.html>`_ covers the ports, registers,
  admission, migration, scheduler, errors and reset.
* `Design review <design_review.html>`_ lists the failing cases found in
  review, their fixes and the tests that cover them.
