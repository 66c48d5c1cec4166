Esbjerg-IME documentation
=========================

Esbjerg-IME is an inline memory encryption and integrity engine for byte-addressable
persistent memory, in a large and a small build. Its documents are:

- Esbjerg-IME interface specification. Everything seen at the ports and registers, the
  formats and the ordering rules, complete enough to verify from.
- Esbjerg-IME architecture. How the units, the metadata chains and the persistence scheme
  work, and the budgets.
- Design review. Every fault found in the plan, its fix and the test that covers it.
- Protocol models. The Murphi models of the chain protocol and what they found.
- Top-level verification. The bench, its reference model, every test case and the
  measured targets.
- Synthesis. How the ASAP7 flow is run and its results.
- Known issues. Features not built yet, failing tests and missed targets.

Software sees the registers through the C header ``sw/ime_regs.h``.
