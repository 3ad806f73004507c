// omr_base_pkg: the environment's base classes, one per file in dv/base. Used by every
// package of the top-level environment; see the Verification environment chapter.
package omr_base_pkg;
  `include "base/omr_seed.svh"
  `include "base/omr_rng.svh"
  `include "base/omr_report.svh"
  `include "base/omr_transaction.svh"
  `include "base/omr_channel.svh"
  `include "base/omr_publisher.svh"
  `include "base/omr_component.svh"
  `include "base/omr_watchdog.svh"
endpackage
