// =============================================================================
// lint_waivers_slang.f : lint waivers for slang, each with its reason
// =============================================================================

// Width casts in parameterized code are needed for some parameter values and
// redundant for others.
-Wno-useless-cast
