# tool bindings used by the top-level Makefile

SIMULATE          := tools/simulate
ELAB_CHECK_SCRIPT := tools/elab
SYNTHESIZE        := gatesyn
EQUIVALENCE       := eqcheck
LAYOUT_EXE        := /usr/local/bin/laypnr
REQUIRED_TOOLS    := gatesyn poppy
