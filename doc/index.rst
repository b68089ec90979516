Slamet-DDRC
===========

Slamet-DDRC is a six-port DDR5-3200 RDIMM memory controller with x4 chipkill
ECC, row-hammer mitigation, frame-aligned refresh and a streaming read class.
The documents are:

- ``interface.rst``, the interface specification: ports, bursts, registers,
  the DFI-style port, the Reed-Solomon code, ordering and errors.
- ``architecture.rst``, the design unit by unit, with every unit's ports.
- ``ordering_models.rst``, the Murphi models of the same-line protocol and of
  the pick pipeline.
- ``design_review.rst``, the review findings, their fixes and covering tests.
- ``test_plan.rst``, the unit and top-level tests and what each covers.
