# ASAP7 RAM macros

# Macros instantiated by fsh_ram_sp and fsh_ram_1r1w under FSH_ASAP7_MACROS
FSH_MACROS := fakeram7_256x32 fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach m,$(FSH_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(FSH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
