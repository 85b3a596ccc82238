# Part of the top-level harness that is the same in every build: the reference model, the
# synthesizer and the test files other than tests.cpp. build.sh makes it once and links the
# objects into every harness, so each build compiles only tests.cpp, tb_env.cpp and the design.
OUT ?= build/top-harness
SOURCES := $(filter-out dv/top/tests.cpp,$(wildcard dv/top/tests*.cpp)) dv/synth/bg_synth.cpp \
  $(filter-out dv/model/test_%,$(wildcard dv/model/*.cpp))
OBJECTS := $(patsubst %.cpp,$(OUT)/%.o,$(SOURCES))
CXXFLAGS := -std=c++17 -O3 -faligned-new -fcf-protection=none -MMD -MP -Idv/top -Idv/model -Idv/synth

# The list of objects, rewritten only when a source comes or goes. They are linked as objects,
# not as an archive, because the tests register themselves from static constructors.
.PHONY: all
all: $(OBJECTS)
	@printf '%s\n' $(abspath $(OBJECTS)) > $(OUT)/objects.new
	@if cmp -s $(OUT)/objects.new $(OUT)/objects.txt; then rm $(OUT)/objects.new; \
	  else mv $(OUT)/objects.new $(OUT)/objects.txt; fi

$(OUT)/%.o: %.cpp
	@mkdir -p $(dir $@)
	$(CXX) $(CXXFLAGS) -c $< -o $@

-include $(OBJECTS:.o=.d)
