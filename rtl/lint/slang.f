// warnings beyond the defaults, all of them errors
-Wextra
-Werror
