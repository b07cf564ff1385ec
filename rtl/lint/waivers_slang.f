// =============================================================================
// waivers_slang.f : lint waivers for the design, each with its reason
// =============================================================================

// A unique case keeps a default arm that assigns known values, so a value
// outside the listed arms never builds a latch or reaches X in simulation.
-Wno-case-redundant-default

// A cast to a width taken from a size parameter can match the source width at
// the default sizes and still be needed at the reduced sizes of the proofs.
-Wno-useless-cast
