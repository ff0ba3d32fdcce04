// =============================================================================
// rtl/lint/slang.f : slang options and waivers, each with its reason
// =============================================================================
-Wextra
-Werror

// Width casts in parameterized code are same-type only for some parameter values.
-Wno-useless-cast
