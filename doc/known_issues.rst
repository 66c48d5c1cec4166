Known issues
============

Each line is one open issue and its reason. A line is removed when its issue is closed.

- Re-encryption on minor overflow (ime_reenc) is not built. It comes after the read and
  write path in the build order.
- Format and boot recovery (ime_recover) are not built, so a region can only be started
  from a CLEAN record over a preformatted image. They come after the read and write path.
- The power-fail drain and the orderly shutdown in ime_root are not built. They need
  re-encryption and every unit at the top level to be in place.
- ime_top does not yet instantiate the units and ties its outputs off, so every top-level
  test fails. Units are wired in as they land.
- The tests marked planned in the design review do not exist yet. They need the
  integrated top.
- A carry out of the low 33 bits of a page's major into the generation bits is not
  detected. A single page rewritten at the write ceiling of about 0.14 lines a cycle
  reaches it after about 2^40 writes, some 4.5 hours, and its IVs could then repeat those
  of a later format generation. The specification does not yet say what the engine does
  at that point.
