// =============================================================================
// lint/slang.f : slang options and waivers
// =============================================================================

-Wextra
-Werror
--error-limit=50

// The message-class function keeps a default arm under unique case so that an
// undefined code returns the empty class in synthesis as well.
-Wno-case-redundant-default

// Width casts in parameterized modules are the identity for some parameter
// values and not for others, so they stay written out in every instance.
-Wno-useless-cast
