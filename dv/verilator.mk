# Verilator binary builds

# Verilator writes the C++ of a binary and $(MAKE) compiles it, so that under make -jN every
# build and runner shares the same N job slots. A make without -j compiles on JOBS jobs.
VERILATOR_BINARY := --cc --exe --main --timing
MODEL_MAKE = $(MAKE) --no-print-directory $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))
KEEP_OBJECTS ?=

# Most unit testbenches run for seconds but took minutes to compile, so their C++ is built
# without optimization (UNIT_BUILD). Verilator unrolls loops of at most 8 passes, because with its
# default of 64 the tracks testbench at small table sizes became one function of 340,000 lines.
UNIT_BINARY := $(VERILATOR_BINARY) --unroll-count 8
UNIT_BUILD := OPT_FAST=-O0

# Compile and link a Verilated binary, then drop its objects and precompiled headers (about
# 160 MB for the top), which no later step reads:
# $(call build_model,<folder>,<top module>[,<make settings>])
build_model = ($(MODEL_MAKE) -C $(1) -f V$(2).mk $(3) \
	$(if $(KEEP_OBJECTS),,&& rm -f $(1)/*.o $(1)/*.gch $(1)/*.a $(1)/*.d))
