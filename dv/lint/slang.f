# Slang options for make lint. Add a waiver as -Wno-NAME, with its reason on
# the line above.
-Wextra
-Werror
