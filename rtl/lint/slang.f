// =============================================================================
// rtl/lint/slang.f : slang options and waivers, each with its reason
// =============================================================================
-Wextra
-Werror

// A width cast to a named width stays where that width equals its operand's,
// which in parameterized code holds for some builds or parameter values only.
-Wno-useless-cast
