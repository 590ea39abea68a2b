# PDK macros behind the RAM wrappers in rtl/common, one per organization used.
# PLATFORM_DIR is the layout flow's asap7 platform folder.

RAM_MACROS := fakeram7_128x64 fakeram7_256x256 fakeram_256x64 fakeregfile_64x64 fakeregfile_32x46

# Plain assignments, because a make started from make inherits the lists
# and would add the macros again.
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
