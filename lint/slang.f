// =============================================================================
// slang.f : slang lint options and waivers for the RTL
// =============================================================================

// Every waiver is a -Wno option, and the comment above it gives the reason.
