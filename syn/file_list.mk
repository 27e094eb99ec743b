# File list reader

# Read a file list in line order with its nested -f lists expanded: the list's
# path from the repository root, then the root. Paths in a list are relative
# to the root.
krk_list_words = $(shell sed 's/^-f[[:space:]]*/-f@/' $(2)/$(1))
krk_list_nested = $(call krk_list_expand,$(patsubst -f@%,%,$(1)),$(2))
krk_list_expand = $(foreach item,$(call krk_list_words,$(1),$(2)),$(if $(filter -f@%,$(item)),$(call \
  krk_list_nested,$(item),$(2)),$(item)))

# Sources, include folders and defines of an expanded list
krk_list_sources = $(filter %.sv,$(1))
krk_list_incdirs = $(patsubst +incdir+%,%,$(filter +incdir+%,$(1)))
krk_list_defines = $(patsubst +define+%,%,$(filter +define+%,$(1)))
