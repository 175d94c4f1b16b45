# host checkers and their bind files
