// slang options of the lint builds, each waiver with its reason

// We write width casts such as 13'(a - b) to state the result width even
// where the operands already have it.
-Wno-useless-cast

// A unique case also gets a default arm, so synthesis sees no latch while
// simulation still checks that exactly one arm matches.
-Wno-case-redundant-default
