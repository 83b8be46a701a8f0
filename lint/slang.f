// =============================================================================
// lint/slang.f : slang options and waivers
// =============================================================================

-Wextra
-Werror
--error-limit=50

// The message-class function keeps a default arm under unique case so that an
// undefined code returns the empty class in synthesis as well.
-Wno-case-redundant-default
