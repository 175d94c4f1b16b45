# uart checkers and their bind files
