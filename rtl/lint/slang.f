// slang options and waivers, one a line with its reason above
-Wextra
-Werror
