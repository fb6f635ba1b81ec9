// Warning groups for every build and testbench; any warning fails the lint
-Wextra
-Wconversion
-Wpedantic
-Wunused
-Werror
--error-limit=0

// kt_pkg holds the sizes, types and offsets of every unit, and a build uses only some
-Wno-unused-package-parameter
-Wno-unused-package-typedef

// The model list has a model for every macro shape the RAM wrappers can pick, and a build
// instantiates only some of them.
-Wno-unused-def

// Signals named unused_* collect bits that are read by nothing on purpose, which Verilator
// accepts by name.
-Wno-unused-but-set-variable

// A size cast in a parameterized module is a no-op for some parameter values only.
-Wno-useless-cast

// Loop indices, genvars and $clog2 give signed int, so sizes and indices mix signs everywhere;
// widths are still checked by -Wconversion's other warnings and by Verilator.
-Wno-sign-conversion

// Every case carries a default by house rule, also a unique case whose items cover all values.
-Wno-case-redundant-default
