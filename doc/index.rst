Slamet-DDRC
===========

Slamet-DDRC is a six-port DDR5-3200 RDIMM memory controller with x4 chipkill
ECC, row-hammer mitigation, frame-aligned refresh and a streaming read class.
The README at the top of the repository gives the features, the make targets
and the measured results. The documents in this directory are:

- Slamet-DDRC interface specification: ports, bursts, registers, the
  DFI-style port, the Reed-Solomon code, ordering and errors.
- Slamet-DDRC architecture: the design unit by unit, with every unit's ports.
- Ordering models: the Murphi models of the same-line protocol, the pick
  pipeline and the copy window of repair and sparing.
- Design review: the review findings, their fixes and covering tests.
- Test plan: the unit and top-level tests and what each covers, the coverage
  rules and the formal proofs.
