# Generated models are compiled by a recursive make that joins the job server,
# so make -jN bounds the compiles of every model together. Without -j a model
# still compiles on two jobs.
MODEL_JOBS = $(if $(filter -j%,$(MAKEFLAGS)),,-j 2)

# Unit benches are built at -Og unless their runs are very short or very long.
# The large admission bench (make test-admission) compiles in 78 CPU seconds
# at -Og against 69 at -O0 and 99 at -O1, and runs a seed in 3.7 CPU seconds
# against 20.4 and 2.2.
UNIT_OPT ?= OPT_FAST=-Og OPT_SLOW=-O0 OPT_GLOBAL=-Og

# ccache, where installed, serves repeated builds and the mutant copies of the
# repository. Paths under the repository are hashed relative to it, so a copy
# elsewhere hits the same entries. OBJCACHE= turns it off.
ifeq ($(origin OBJCACHE),undefined)
OBJCACHE := $(if $(shell command -v ccache 2>/dev/null),ccache)
endif
export OBJCACHE
export CCACHE_BASEDIR := $(CURDIR)
