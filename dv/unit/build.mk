# Output of the unit testbench builds

# A build from scratch compiles fastest as one translation unit, without the
# precompiled headers and the repeated header parsing of a split build. A
# mutant rebuild wants one file per class instead, so that the compiler cache
# returns every file that its change left alone, and scripts/mutants.py asks
# for that with SZB_UNIT_SPLIT=1.
ifeq ($(SZB_UNIT_SPLIT),1)
UNIT_OUTPUT := --output-groups 0
else
UNIT_OUTPUT := -MAKEFLAGS VM_PARALLEL_BUILDS=0
endif
