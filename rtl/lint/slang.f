// Extra warnings on unused code, widths and missing cases
-Wextra
// A width cast is written for every parameter value, so it is the same type for some values
-Wno-useless-cast
// The default arm of a unique case gives safe values for codes that cannot occur
-Wno-case-redundant-default
// Warnings fail the lint
-Werror
