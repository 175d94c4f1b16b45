# uart unit sources, repository-relative; one file a line
