# Options for slang on every shipped build

# Report the extra warning set, and fail on any warning
-Wextra
-Werror

# A unique case keeps a default arm so that every output has a value under
# synthesis and in simulation, also for encodings the case does not list.
-Wno-case-redundant-default
