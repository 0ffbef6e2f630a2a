// Options of slang for scripts/lint.sh: every warning is enabled and every warning is an error,
// except those switched off below, each with its reason.
-Weverything
-Werror
// A package serves both shipped configurations and both the simulation and the synthesis
// (SYNTHESIS) paths, so one lint target leaves some of its parameters, types and functions unused
// without any of them being dead code. Verilator's UNUSEDPARAM still reports unused parameters.
-Wno-unused-package-parameter
-Wno-unused-package-typedef
-Wno-unused-package-subroutine
// Verilator -Wall reports unused signals (UNUSEDSIGNAL) and honours the naming convention
// "*unused*" for bits left unused on purpose (unit outputs no counter takes, fields of a shared
// type); slang's check has no such convention, so unused signals are left to Verilator.
-Wno-unused-but-set-variable
// rtl/common/common.f lists the whole common-cell library; a configuration instantiates only
// some of the cells. Verilator does not report unused modules either.
-Wno-unused-def
// Assignments between packed arrays of equal total width but different dimensions (a flat bus
// and its view as units of 64 bits) are defined bit for bit by the language and used on purpose
// for the message and flit unit views.
-Wno-packed-array-conv
// Casts of a configuration-sized vector to a fixed width (4'(module_mask) for the NM modules of a
// configuration, a count to its counter width) adapt the width where the configuration is
// smaller and are no-ops where it has the full width (four modules); the same source serves
// every configuration of the parameter range.
-Wno-useless-cast
